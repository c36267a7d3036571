Host Port
=========

Structure
---------

The host port (``ade_mec_host``) is the AXI4 slave of the block. Every host
channel passes through a bypass skid buffer (``ade_skid``), so each ready
towards the host comes from a flop. A request is checked on the port side of
its skid buffer as it is accepted, and passed to the request unit with its
check. The responses of the request unit leave through their own skid buffers,
so the only line data the unit holds is one R beat. The submodules and queues
are listed in the following table.

=========================  ====================================================
Part                       Contents
=========================  ====================================================
u_ar_skid, u_aw_skid       request fields (ID, address, len, size, burst)
u_w_skid                   W beat with the last flag counted from ``awlen``
u_r_skid, u_b_skid         responses of the request unit
u_owed                     ``ade_fifo`` of the ``awlen`` of every accepted AW
                           whose W beats are owed, REQ_DEPTH + 2 deep
u_rd_events, u_wr_events   ``ade_mec_host_events``, four refused bursts per
                           channel that wait for their response
=========================  ====================================================

No channel accepts a transfer until the first clock edge after reset, because
every host ready is gated by a flop that rises then.

Checks
------

A request is checked when it is accepted on the host port, and the check
travels in ``host_req_t.check``. The checks are listed in the following
table in order of precedence, as the interface specification states them.

========  ===========================================================  =============
Check     Condition                                                    Result
========  ===========================================================  =============
state     zeroize in progress, or the state is not READY or FLUSH      HCHK_STATE
region    an address bit at or above LINES_LOG + 6 is set              HCHK_DECERR
burst     FIXED or reserved burst, size above 4, INCR that ends past   HCHK_BURST
          its line, WRAP of a length other than 2, 4, 8 or 16 beats,
          unaligned WRAP start, or WRAP of more than 64 bytes
========  ===========================================================  =============

The region test is an AND-OR of the address with a mask held in a flop and
loaded from LINES_LOG every cycle. LINES_LOG changes only in OFF, where every
request fails the state test, so the one-cycle lag is never seen. The INCR
end is the aligned start plus (len + 1) x 2^size, an 11-bit add once len is
below 64, and len of 64 or more always crosses. ``awlock`` and ``arlock`` are
ignored, so an exclusive access completes as a normal one.

A request that waits in its skid buffer keeps the check and the FLUSH mark of
its acceptance in a register of its channel. A skid buffer holds a request
only when nothing newer has been accepted on that channel, so one register
per channel is enough, and a request taken straight through uses the check of
the current cycle.

Flow to the request unit
------------------------

The AR and AW paths pass a request when the request unit is ready and none of
the following holds:

- The request was accepted while the state was FLUSH and the FLUSH has not
  ended. Requests accepted before the FLUSH command go on, because the flush
  waits for them. A zeroize releases every held request.
- The event queue of its channel is full. The queue fills only with four
  refused bursts whose responses are still owed, and holding back every
  request then, refused or not, keeps the checks off the valid path.
- For a read, a write whose last W beat was accepted no later than the AR has
  not yet been passed.

W beats are accepted on the host port only while ``u_owed`` holds an AW,
which is never in the cycle of that AW. The beats of a burst are counted
against its ``awlen``, and ``host_wlast`` is not read. A beat passes to the
request unit only for an AW already passed to it, tracked by a counter of
AWs passed whose last beat has not followed.

A read joins the block at its AR and a write at its last W beat, and on a tie
the write goes first. The two skid buffers hold at most one of each, so a
single flag records which of a held AR and a held last W beat came first. A
last W beat waits for an older AR, except for an AR held by FLUSH, so that the
writes the flush waits for can join. A last beat once offered stays offered,
also when the FLUSH ends before the request unit takes it.

Every transfer offered to the request unit stays offered and unchanged until
it is taken. The conditions above can only release a waiting transfer, never
withdraw one: a FLUSH holds only requests accepted during it, an event queue
fills only with handoffs of its own channel, and a read never waits for a
younger write.

Responses and zeroize
---------------------

R and B come from the request unit in order and leave through their skid
buffers. From the cycle ``ctl_zeroize`` rises, a response still in a skid
buffer leaves as SLVERR with zero data, so no plaintext and no OKAY leaves
after the command. A beat that is still waiting when the zeroize ends keeps
that form until it is taken, marked by one flop per channel.

The traffic counters of the control unit count bursts where the host takes
their response. ``host_ctl_read_done`` pulses in the cycle the last R beat of
a burst is taken and ``host_ctl_write_done`` in the cycle a B is taken,
whatever the response. Both are combinational from ``host_rready`` and
``host_bready``, and feed only the enables of the two counters. The payload of a
waiting beat changes only in the cycle a zeroize starts. Note that the data
flops of the R skid buffer keep the last parked beat until another beat is
parked. That beat is never sent again and no port reads it, but a zeroize does
not clear it.

Error events
------------

A refused burst raises its event when its response is sent: a read at its
last R beat, a write at its B, as the specification places the errors of
requests. Each channel numbers its bursts at handoff and at response with two
8-bit counters. At handoff a refused burst writes its number, check and line
into its event queue, and a response whose number matches the next entry
marks that entry due with a keep bit. The keep bit follows the response
actually sent, as listed in the following table.

==========  ==================================================================
Check       Event raised when
==========  ==================================================================
STATE       the response is SLVERR and was not turned into SLVERR by a zeroize
BURST       the response is SLVERR, was not turned into SLVERR by a zeroize,
            and the state is not LOCKED
DECERR      the response is DECERR (``host_ctl_decerr``)
==========  ==================================================================

A burst accepted during a zeroize is passed with the STATE check and raises
no event, as the specification requires, and a held request keeps that mark
from its acceptance.

One event leaves per cycle from a register. Of two due together the lower
code goes first, and a read before a write, unless one of them waited in the
previous cycle, which then goes. A STATE event carries index 0 and a BURST
event the line of the burst's address. Requests wait for room in their
queue, so no event is lost, and a queue frees its entry within two cycles of
the response.

Assertions
----------

The checker ``ade_mec_host_chk`` holds the following assertions.

==================  ===========================================================
Assertion           Property
==================  ===========================================================
a_host_*_hold       AR, AW and W of the host stay valid and stable until ready
a_host_r_hold,      R and B stay valid and stable until ready, except data and
a_host_b_hold       response at the start of a zeroize
a_host_no_exokay    EXOKAY is never returned
a_host_zeroize_r    every R beat during a zeroize is SLVERR with zero data
a_req_*_hold        the transfers to the request unit stay valid and stable
a_host_wlast        ``host_wlast`` marks the last beat of its AW
a_req_w_owed        W beats pass only for AWs already passed, last flag by len
a_host_r_burst      R beats in AR order with the AR's ID, len + 1 beats, RLAST
                    on the last
a_host_b_burst      B in AW order with the AW's ID, only after the burst's last
                    W beat
a_ar_handoff,       requests pass in acceptance order, none accepted during a
a_aw_handoff        FLUSH before it ends, and no read ahead of an older write
a_wlast_handoff     no last W beat first offered ahead of an older read that is
                    not held by FLUSH
a_ar_state_check    a request accepted outside READY and FLUSH carries STATE
a_err_code,         host events are BURST or STATE, STATE with index 0, and at
a_err_state_index,  most one event a cycle
a_event_one
a_outstanding       fewer than 4 x REQ_DEPTH + 8 bursts wait for a response
==================  ===========================================================
