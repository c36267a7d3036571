============
Known Issues
============

1 Failing Tests
===============

The tests below are in the suite and fail on the current design. The test
runner reads this table and reports each of them as an expected failure.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason

2 Missed Targets
================

No target has been measured as missed.

3 Features Not Built
====================

None listed.

4 Skipped or Waived Checks
==========================

None listed.
