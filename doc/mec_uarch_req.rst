Request Unit
============

The request unit ``ade_mec_req`` holds every host request from acceptance to
its answer. It keeps the request table, orders the requests, checks same-line
hazards, drives the lookups, the cipher jobs and the memory commands of each
request, holds the plaintext in two line buffers, compares the data MACs and
releases R beats and B responses in host order. A write completion queue
keeps the B order and the line hazard of writes whose memory writes are still
in flight after their entry has been freed.

The unit is built from the submodules listed in the following table.

===========================  ==================================================
Module                       Contents
===========================  ==================================================
``ade_mec_req``              submodule wiring, read buffer port arbitration,
                             zeroize view of the host responses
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
``ade_mec_req_beat``         beat address step of INCR and WRAP bursts
``ade_mec_req_lbuf``         read and write line buffers, zeroize sweep
``ade_mec_req_mac``          stored MACs, write tags, MAC compare
``ade_mec_req_err``          error port
``ade_mec_req_pick``         round-robin pick of one entry
``ade_mec_req_pkg``          tweak and J0 blocks, memory addresses, MAC beat
===========================  ==================================================

The ports are those of the unit interface, without the DECERR and burst
count outputs, because the host port reports those events when it sends the
response of a refused request.

Request Table
-------------

The table has REQ_DEPTH entries, and entry k owns slot k of both line
buffers. Every request accepted from the host port takes an entry, a refused
one (check other than OK) included, so that every request is answered by the
same ordered path. A read takes its entry at AR, the lowest free one, and a
write at AW, the highest free one, so an AR and an AW of one cycle take
different entries while two are free. An AW is taken only while fewer than
REQ_DEPTH / 2 entries hold writes and the write completion queue has a free
record. When a single entry is free and both channels want it, they take it
by turns, so a read stream can not starve the writes. No request is taken
in the first cycle after reset.

A read frees its entry once its beats have been read into the R output
queue, and a write record is reused once its B is loaded, so the entries
alone do not bound the bursts that the host sees in flight. Two counters
therefore hold the reads from AR to the last R beat taken and the writes
from AW to the B taken, and an AR or an AW is refused while its counter
stands at REQ_DEPTH.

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
tweak              tweak job asked, taken by the XTS unit, done
read dues          data beats, MAC beat, plaintext beats, read tag and read
                   pad still due
verified           MAC compare passed
write dues         write pad and write tag due, MAC command taken
released           last R beat of the read issued
=================  ============================================================

A read frees its entry when its last R beat has been issued and nothing is
due to it: no memory beat, plaintext beat, tag, pad, tweak or lookup result.
A write hands its entry to the write completion queue when its MAC command
has been taken by the memory port and nothing is due, or when it has failed
and nothing is due. The candidates are registered and one write is handed
over per cycle, a cycle after it became a candidate. A tweak or pad job
once taken is followed to its end, so the context of an entry in the cipher
and MAC units never outlives the entry: a pad follows its line read or its
data jobs, which both always complete, and the entry waits for the tag.

Issue and Hazards
-----------------

Requests join the issue order queue, a circular buffer of REQ_DEPTH entries
that takes two joins per cycle. A read joins at AR and a write at its last W
beat, and when both happen in one cycle the write joins first. Refused
requests do not join, because they make no access. The head of the order is
issued when no earlier request of its line stands in its way, and the
requests behind it wait.

The hazard compare is registered. A read that joins while the order is
empty becomes the head at once and has its line compared in the join cycle.
A write always passes through the queue. A head taken from the queue has its
line read from the table first and compared in the next cycle. The head is issued in the cycle after its compare, and the
compare is repeated every cycle while it waits. A conflict is an issued
entry of the same line, of which the entry or the head writes, or a
completion record of the same line whose write was issued and whose B has
not been sent or whose memory writes have not returned. Every request ahead
of the head in the order has been issued and every request behind it has
not, so the issued entries are exactly the earlier requests. Between the
compare and the issue the set of conflicts can only shrink, because only the
head itself is issued, and a write moves from its entry to its record in one
clock edge.

A head is issued one cycle after a read joins an empty order and three
cycles after the previous issue otherwise. The issue sends the first lookup on
``req_tree_lookup``, with incr for a full-line write. The second lookup of a
partial write, with incr, goes ahead of a new issue on the same port.
Results come back on ``tree_req_result`` in any order and are registered. A
result for an entry that expects none is ignored.

Reads
-----

A read asks for its tweak at AR on ``req_xts_rd_job``. A result with counter
zero makes the read release-ready with zero data. Any other counter asks for
the data line read and then the MAC beat read on ``req_mem_rcmd``, once the
tweak job of the entry has been taken by the XTS unit. The read command stage
can pick the entry in the cycle of its registered result. The stage holds the
line index and adds the base at its output, where the memory port registers
the address. The pad job (J0 from the counter, kind 0, the line index)
follows on the read lane once the data read has been taken, so a pad never
reaches the MAC unit without the four blocks of its context.

Plaintext beats from ``xts_req_plain`` are written into the read slot. The
MAC beat gives the stored MAC, bytes (i mod 2) x 8 to (i mod 2) x 8 + 7 of
the beat, and ``mac_req_rd_tag`` gives the tag. Whichever arrives first is
kept in the entry's MAC cell, and the second is compared with it in the next
cycle. A MAC beat and a tag of different entries in one cycle use the two
compare lanes. A read is release-ready when the compare passed and all four
plaintext beats have landed, or when it failed. A memory error on any beat
of its line or MAC read fails it with MEM_READ, which outranks a MAC
failure. A failed lookup fails it with the node error of the result.

Release
-------

The read response order queue holds the burst of every read in AR order
(entry, ID, offset, length, size, burst type, check). Its head is released
when its entry is release-ready, and the release decides the response once
for the whole burst, by the first matching row of the following table.

=============================================  ===============================
Condition at release                           Response, data
=============================================  ===============================
zeroize                                        SLVERR, zero
refused with STATE                             SLVERR, zero
LOCKED, or any state but READY and FLUSH       SLVERR, zero
refused with DECERR                            DECERR, zero
refused with BURST                             SLVERR, zero
failed                                         SLVERR, zero
counter zero                                   OKAY, zero
otherwise (compare passed, four beats landed)  OKAY, plaintext
=============================================  ===============================

The last row is the release gate. The beat generator steps through the
burst's addresses in its wrap order, reads the 16-byte block of each beat
from the read slot and offers it on R in the next cycle, directly while the
four-beat output queue is empty and through the queue otherwise. The read
slot's port is shared with the partial-write merge, and the two take turns
when both ask.

Writes
------

A write asks for its tweak at AW on ``req_xts_wr_job``. Its W beats are
counted by awlen and placed by address into a one-line assembler of 64
bytes and 64 strobes, which merges beats that return to one 16-byte block in
a narrow or WRAP burst. Strobes outside a beat's active lanes are dropped.
The last beat writes the line and its strobes into the write slot in one
cycle, because the write buffer has a bank per beat. The write is full when
all 64 strobes are set.

A full-line write is issued with incr. A partial write is issued without
incr, reads and verifies the line as a read does (counter zero gives zeros
with no access), and after a passed compare sends its second lookup with
incr. A first result of CTR_MAX refuses a partial write at once with COUNTER,
so a write that can not take its counter makes no memory access.

The data sequence of a write starts when its write-phase result is in, its
tweak is done (``xts_req_tweak_done``) and, for a partial write, its
plaintext has landed. It takes one line of the memory write data queue
(MEM_WQ_LINES lines, each returned by ``mem_req_wline_sent``), queues the
data command on ``req_mem_wcmd`` and sends the four data jobs in beat order.
Each data block is the write slot beat where its strobe is set and the read
slot beat (or zero for counter zero) elsewhere, so the merge happens as the
block is read and no line buffer is written twice. The write pad follows on
the write lane. The MAC command is sent when ``mac_req_wr_tag`` has arrived,
with the tag's first 8 bytes at the line's half of the beat and strobes on
those bytes only. Its stage registers the entry's line and record at the
pick and forms the command in the next cycle. A MAC command goes ahead of
the data command of the running sequence, because it lets its write leave
the table, while a data command would only wait in the memory port for
beats that the XTS unit has not yet produced. One data sequence runs at a time, so data commands and
data jobs keep one order. The write lane port takes pads first, then
tweaks, then data blocks.

A line of the write data queue is held from the start of its data jobs until
its W beats have left, about 40 cycles at AES-256 (four jobs, the 32-cycle
forward pipeline and the W beats). Four lines would carry about 6 bytes per
cycle of sequential writes, so MEM_WQ_LINES is 8.

Write Completion Queue
----------------------

The write completion queue has REQ_DEPTH records in flops and is allocated
at AW, in AW order, which is also the order of the last W beats and so the B
order. A record holds the ID, the line, the check, whether the write was
issued, the failure and error code handed over by the entry, a count of
memory writes due, a memory error flag and a count of MEM_WRITE errors still
to raise.

The record index, not the entry, is the index of the data and MAC write IDs
and travels in the tag field of ``req_wcmd_t`` and ``req_bresp_t``, so an
entry can be reused while its memory writes are in flight and no two
outstanding writes share an ID. Reads keep the entry index. Each accepted
write command counts one write due in its record, and each
``mem_req_bresp`` one fewer. The B of the record at the send pointer is sent
when its write has been handed over and no memory write is due. A record is
retired at the retire pointer once its B has been sent, no memory write is
due and its errors have been raised.

Locks, Zeroize and Errors
-------------------------

In LOCKED, and in every state but READY and FLUSH, no request is issued, no
new memory command is queued, and the issue order is emptied. Every request
not yet answered is answered with SLVERR and zero data, except that a read
burst whose first beat has been issued finishes as it began. Memory traffic
already taken completes, and the entries wait for it but not for lookups. A
data sequence already started sends its four jobs and its pad, so the
cipher and MAC contexts stay whole. B responses are sent at once, and their
records are retired when the memory writes have returned.

While ``ctl_zeroize`` is high the unit answers in the same way. It also
ignores every response from the other units, frees entries and retires
records without waiting for them, drops its job, command and lookup stages,
empties its tweak and data job queues and sweeps zeros into both line
buffers. The sweep writes the two read buffer banks and the four write
buffer banks in 2 x REQ_DEPTH cycles, then reads a cleared row into every
bank's output register, and ``req_ctl_zeroized`` rises 2 x REQ_DEPTH + 3
cycles after ``ctl_zeroize`` (67 cycles at the default build, 19 at the
minimum build). The W assembler is cleared at the same time. R beats and B
responses on offer are shown as SLVERR with zero data from the first cycle
of the zeroize.

Every error of a request is raised once, when its response is decided: at
the release of a read and at the load of a B. MEM_WRITE is raised for every
memory write that returns an error, when its response arrives. A refused
request (STATE, DECERR or BURST) raises nothing here, because the host port
reports it. In LOCKED and during a zeroize nothing is raised. These rules act at the
error port's output register, so the choice of the next event depends on
registers only. The error port takes one
event per cycle, so a response with an error waits while the previous event
of its source is pending, and of the events waiting in one cycle the lowest
code goes first, a read before a write. The error raised with a response is
listed in the following table.

===============================================  ==============================
Cause                                            Error (index)
===============================================  ==============================
lookup result NODE_MAC or MEM_READ at level m    NODE_MAC or MEM_READ (node
                                                 line >> 3(m + 1), level m)
lookup result COUNTER, or a partial write whose  COUNTER (line)
first result is CTR_MAX
memory error on a line or MAC read               MEM_READ (line)
MAC compare failed                               DATA_MAC (line)
===============================================  ==============================

Memories and Latency
--------------------

The line buffers sit behind the RAM wrappers and are listed in the following
table. At the minimum build both fall below the wrapper's flop limit.

=================  ==================================  ========================
Buffer             Organization                        Ports used
=================  ==================================  ========================
read line buffer   2 banks by beat parity, each        plaintext write; release
                   2 x REQ_DEPTH rows of 128 bits      or merge read
write line buffer  4 banks by beat, each REQ_DEPTH     whole-line write; data
                   rows of 128 data and 16 strobe      job read
                   bits
=================  ==================================  ========================

A read that meets no hazard spends the cycles listed in the following table
inside the unit, on top of the lookup, the memory and the inverse pipeline.

==========================================  ==================================
Step                                        Cycles
==========================================  ==================================
AR to the lookup on offer                   2
result to the registered result             1
registered result to the data read offered  1
last plaintext beat to the first R beat     3
==========================================  ==================================

Assertions
----------

The checker ``ade_mec_req_chk`` holds the assertions listed in the following
table. The FIFOs inside the unit carry the assertions of the shared wrapper.

==========================  ===================================================
Assertion                   Property
==========================  ===================================================
handshakes                  every valid/ready output holds its valid and
                            payload until taken, except that a zeroize drops
                            the stages and turns R and B to SLVERR
zeroize                     no job, command or lookup on offer during a
                            zeroize, ``req_ctl_zeroized`` only during one and
                            within 2 x REQ_DEPTH + 4 cycles of its start
answered once, in order     R beats follow the ARs in order with their IDs and
                            len + 1 beats, B the AWs in order, and the done
                            pulses match the handshakes
release gate                no burst is released OKAY with data unless its
                            entry's compare passed and its four plaintext
                            beats landed
write share                 writes never hold more than half the entries, and
                            the write count matches the table
hazard at issue             no issued entry or completion record of the line
                            conflicts in the issue cycle itself
line exclusive              the requests in flight on one line are all reads
                            or exactly one write
tweak before data           no data read before the entry's tweak job was
                            taken, and data jobs of a line in beat order
write data room             never more than MEM_WQ_LINES lines of data jobs
                            ahead of the lines sent
==========================  ===================================================
