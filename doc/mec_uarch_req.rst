Request Unit
============

The request unit ``ade_mec_req`` holds every host request from acceptance to
its answer. It keeps the request table, orders the requests, checks same-line
hazards, drives the lookups, the cipher jobs and the memory commands of each
request, holds the plaintext in two line buffers, compares the data MACs and
releases R beats and B responses in host order. A write completion queue
keeps the order and the line hazard of writes whose memory writes are still
in flight after their entry has been freed.

The unit is built from the submodules listed in the following table.

===========================  ==================================================
Module                       Contents
===========================  ==================================================
``ade_mec_req``              submodule wiring, read buffer port arbitration,
                             error port
``ade_mec_req_table``        entry state, allocation, request progress, entry
                             free and write hand-over
``ade_mec_req_issue``        issue order queue, hazard compare, lookup port
``ade_mec_req_seq``          tweak, pad and data jobs, memory commands,
                             write data queue room
``ade_mec_req_rel``          read response order, release decision
``ade_mec_req_rout``         R beats of a released burst, output queue
``ade_mec_req_wcq``          write completion queue, B order and responses
``ade_mec_req_win``          W intake, beat count and placement
``ade_mec_req_wline``        W byte placement and strobe merge of one line
``ade_mec_req_beat``         beat address step for INCR and WRAP bursts
``ade_mec_req_lbuf``         read and write line buffers, zeroize sweep
``ade_mec_req_mac``          stored MACs, write tags, MAC compare
``ade_mec_req_pick``         round-robin pick of one entry
===========================  ==================================================

Request Table
-------------

The table has REQ_DEPTH entries, and entry k owns slot k of both line
buffers. Every request accepted from the host port takes an entry, including
a request that the host port has refused (check other than OK), so every
request is answered in order by the same path. A read takes its entry at AR
and a write at AW. An AW is taken only while fewer than REQ_DEPTH / 2 entries
hold writes and the write completion queue has a free record, and only while
two entries are free, so an AR in the same cycle always finds one. Two
priority encoders, one from each end of the free mask, pick the entries of
an AR and an AW in the same cycle.

The state of each entry is held in flops and is listed in the following
table. Allocation clears every field.

=================  ============================================================
Field              Meaning
=================  ============================================================
busy, write        entry in use, request is a write
refused            check other than OK, answered without service
line               line index of the request address
record             write completion record of a write
joined, full       last W beat taken, every byte of the line written
issued, phase2     first lookup sent, second lookup of a partial write sent
counter            counter of the last lookup result
zero               counter zero in the read phase
fail, code         answer is SLVERR, and the error raised with it
tweak              tweak job queued, accepted, done
read dues          data beats, MAC beat, plaintext beats and read tag due
verified           MAC compare passed
write dues         write tag due, data command sent, MAC command sent
released           last R beat of the read issued
=================  ============================================================

A read frees its entry when its last R beat has been issued and nothing is
due to it: no memory beat, plaintext beat, tag, tweak or lookup result. A
write hands its entry to the write completion queue when its data and MAC
commands have been accepted by the memory port and nothing is due to it, or
when it has failed and nothing is due. The entry is then free. A tweak or pad
job once accepted is always followed to its end, so the context of an entry
in the cipher and MAC units never outlives the entry.

Issue and Hazards
-----------------

Requests join the issue order queue, a circular buffer of REQ_DEPTH tags that
takes two joins per cycle. A read joins at AR and a write at its last W beat,
and when both happen in one cycle the write joins first. Refused requests do
not join, because they make no access. The head of the queue is issued when
no earlier request to its line stands in its way, and the requests behind it
wait.

The hazard compare is registered. The head's tag, line and write flag are
loaded into registers, the head line is compared in the next cycle with the
line of every issued entry and of every write completion record still in
flight, and the result is registered. The head is issued in the cycle after.
A conflict is an issued entry to the same line, busy, of which the entry or
the head writes, or a completion record to the same line whose B has not been
sent or whose memory writes have not returned. Every request ahead of the
head in join order has been issued, and every request behind it has not, so
the issued entries are exactly the earlier requests. Between the compare and
the issue the set of conflicts can only shrink, because only the head itself
is issued, and a write moves from its entry to its record in one clock edge.
A head is issued at most every three cycles, which is above the request rate
of every target.

The issue sends the first lookup on ``req_tree_lookup``: incr is set for a
full-line write. The second lookup of a partial write, with incr, goes ahead
of a new issue on the same port. Results come back on ``tree_req_result`` in
any order and are registered before use. A result for an entry that expects
none is ignored.

Reads
-----

A read asks for its tweak at AR on ``req_xts_rd_job``. A result with counter
zero makes the read release-ready with zero data. Any other counter queues the
data line read and the MAC beat read on ``req_mem_rcmd``, and the data read
waits until the tweak job has been accepted by the XTS unit. The pad job (J0
from the counter, kind 0, the line index) follows on the read lane once the
data read has been sent, so a pad never reaches the MAC unit without the
blocks of its context.

Plaintext beats from ``xts_req_plain`` are written into the read slot. The
MAC beat gives the stored MAC, bytes (i mod 2) x 8 to (i mod 2) x 8 + 7 of the
beat, and ``mac_req_rd_tag`` gives the tag. Whichever arrives first is kept in
the entry's MAC cell, and the second is compared with it in the next cycle.
A read is release-ready when the compare passed and all four plaintext beats
have landed, or when it failed. A memory error on any beat of its data or
MAC read fails it with MEM_READ, and the compare is then not used. A failed
tree lookup fails it without a request error, because the tree unit reports
the node error.

Release
-------

The read response order queue holds the burst of every read in AR order
(tag, ID, offset, length, size, burst type, check). Its head is released when
its entry is release-ready, and the release decides the response once for
the burst: the refused code, SLVERR for a failure or a lock, OKAY with zero
data for counter zero, or OKAY with the plaintext. An OKAY response with
plaintext is decided only from the passed compare and the four landed beats,
which is the release gate. The beat generator steps through the burst's
addresses in its wrap order, reads the 16-byte block of each beat from the
read slot and places it into a three-beat output queue. The read slot's port
is shared with the partial-write merge, and the two take turns when both ask.

Writes
------

A write asks for its tweak at AW on ``req_xts_wr_job``. Its W beats are
placed by address into a one-line assembler of 64 bytes and 64 strobes, which
merges beats that return to one 16-byte block in a narrow or WRAP burst. The
last beat (by awlen) writes the line and its strobes into the write slot in
one cycle, because the write buffer has a bank per beat. Strobes outside a
beat's active lanes are dropped. The write is full when all 64 strobes are
set.

A full-line write is issued with incr. A partial write is issued without
incr, reads and verifies the line as a read does (counter zero gives zeros
with no access), and after a passed compare sends its second lookup with
incr. The data sequence of a write starts when its write-phase lookup
passed, its tweak is done and, for a partial write, its plaintext has landed.
It takes one line of the memory write data queue (MEM_WQ_LINES lines, each
returned by ``mem_req_wline_sent``), pushes the data command on
``req_mem_wcmd`` and sends the four data jobs in beat order. Each data block
is the write slot beat where its strobe is set and the read slot beat (or
zero for counter zero) elsewhere, so the merge happens as the block is read
and no line buffer is written twice. The write pad follows on the write lane,
and the MAC command is sent when ``mac_req_wr_tag`` has arrived, with the
tag's first 8 bytes at the line's half of the beat and strobes on those bytes
only. One data sequence runs at a time, so data commands and data jobs keep
one order.

Write Completion Queue
----------------------

The write completion queue has REQ_DEPTH records in flops and is allocated at
AW, in AW order, which is also the order of the last W beats and so the B
order. A record holds the ID, the line, the check, the failure and error code
handed over by the entry, a count of memory writes due and a memory error
flag. The record index, not the entry, is the index of the memory write IDs,
so an entry can be reused while its memory writes are in flight without two
outstanding writes sharing an ID. Reads keep the entry index, and read and
write IDs are separate AXI ID spaces.

Each accepted memory write command counts one write due in its record and
each ``mem_req_bresp`` one fewer. The B of the record at the send pointer is
sent when its write has left the table and no memory write is due, with
SLVERR on a failure, a memory error or a refused check. A record is retired
at the retire pointer once its B has been sent and no memory write is due.

Locks, Zeroize and Errors
-------------------------

In LOCKED, and in every state but READY and FLUSH, no request is issued, no
memory command is queued and the issue queue is emptied. Every request not
yet answered is answered with SLVERR and zero data, except that a read burst
whose first beat has been issued finishes as it began. Memory traffic already
issued completes, and the entries wait for it. Pads follow their data as in
normal operation, so the cipher and MAC contexts stay whole.

While ``ctl_zeroize`` is high the unit answers in the same way, and in
addition ignores every response from the other units, frees entries and
retires records without waiting for them, drops the job and command stages,
and sweeps zeros into both line buffers. The sweep writes both read buffer
banks and the four write buffer banks in 2 x REQ_DEPTH cycles, then reads a
cleared row into every bank's output register, and ``req_ctl_zeroized`` rises
(2 x REQ_DEPTH + 2 cycles after ``ctl_zeroize``). The W assembler is cleared
at the same time. R beats and B responses offered on the host side are shown
as SLVERR with zero data from the first cycle of the zeroize.

Request errors (DATA_MAC, COUNTER, MEM_READ) are raised once per request,
when its response is decided: at the release of a read and at the load of a
B. MEM_WRITE is raised for every memory write that returns an error. No
error is raised in LOCKED or during a zeroize. The error port takes one event
per cycle, so a response with an error waits while the previous one of its
kind is pending, and of two events in one cycle the lower code goes first.

Assertions
----------

The checker ``ade_mec_req_chk`` holds the assertions listed in the following
table.

==========================  ===================================================
Assertion                   Property
==========================  ===================================================
handshakes                  every valid/ready output holds its valid and
                            payload until taken (except under zeroize)
release gate                no R beat with OKAY and data leaves for an entry
                            whose compare has not passed
answered once               every accepted request is answered exactly once,
                            reads in AR order and writes in AW order
write share                 writes never hold more than half the entries
hazard                      no lookup is issued for a line while an earlier
                            conflicting request is in flight
tweak before data           no data read and no data job before the tweak of
                            the entry was accepted or done
write data room             data sequences never exceed MEM_WQ_LINES lines
queues                      no queue of the unit overflows
==========================  ===================================================
