Top Level
=========

The top level (``ade_mec_top``) has no parameters and no logic of its own. It
wires the seven units by name with the unit signals of the interface list,
each signal named source_destination_meaning. Every unit takes the ``rst_n``
port directly, because the specification leaves the synchronous release to
the integrator. The build is chosen by the defines of
``rtl/build_mec_default.f`` or ``rtl/build_mec_min.f``, read before
``rtl/ade_mec.f`` (synthesizable units) or ``rtl/ade_mec_sim.f`` (units,
macro models and checkers).

The traffic counts CNT_READS and CNT_WRITES and the DECERR event reach the
control unit from the host port, where the host takes the response. The
request unit's ``req_ctl_decerr``, ``req_ctl_read_done`` and
``req_ctl_write_done`` are left open, with a lint waiver at the instance.

The checker ``ade_mec_top_chk`` holds the reset behaviour of the ports. Its
assertions are listed in the following table.

================  ============================================================
Assertion         Property
================  ============================================================
a_reset_quiet     while ``rst_n`` is low every valid and ready output of the
                  register, key, host and memory ports and ``irq`` are low
a_reset_ready     the host AR and AW readies and ``key_ready`` are high within
                  two cycles of the release
================  ============================================================

The block is linted (Verilator ``-Wall`` and slang), elaborated and
synthesized by the top Makefile with ``BLOCK=mec``. The lint waivers of the
block are in ``rtl/mec/lint_waivers.vlt``, each with its reason.
