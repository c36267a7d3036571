==========================================================
Addison-CTE Memory-Encryption Controller Microarchitecture
==========================================================

1 Design
========

The controller is built from seven units around one request table. The host
port checks each burst and passes it to the request unit, which owns the
order of every response. The request unit looks up each line's counter in
the tree unit, asks the XTS unit for tweaks, pads and data blocks, and sends
its data and MAC traffic through the memory port. The MAC unit hashes
ciphertext as it passes, read beats straight from the memory port and write
blocks straight from the forward pipeline, so no unit stores ciphertext. The
control unit holds the registers and the keys, sets up the key material at
INIT and broadcasts the state, the configuration and the zeroize.

The units are listed in the following table.

=============  ==============================================================
Module         Contents
=============  ==============================================================
ade_mec_ctl    registers, key store, INIT key setup, states, errors, zeroize
ade_mec_host   host AXI4 slave, burst checks, W staging order, R and B skids
ade_mec_req    request table, hazards, line buffers, sequencing, release
ade_mec_xts    forward and inverse AES pipelines, round keys, tweak table
ade_mec_mac    read and write GHASH lanes with per-context accumulators
ade_mec_tree   metadata cache, counter pipeline, walks, write-back, init,
               flush
ade_mec_mem    memory AXI4 master, arbitration, W order, response routing
=============  ==============================================================

1.1 Read
--------

A read takes a table entry at its AR and asks for its tweak on the
read-class port of the XTS unit at once. Its lookup returns the line counter,
either at once on a cache hit or when a walk has brought the level-0 node in.
A counter of zero completes the read with zero data. Otherwise the request
unit asks for the pad and issues the MAC beat and the data line. Each data
beat goes from the memory port into the inverse pipeline and, in the same
cycle, into the read lane of the MAC unit. The plaintext lands in the entry's
read buffer slot, and the tag is compared with the stored MAC. The read is
released on R in join order once the compare has passed.

1.2 Write
---------

A write takes an entry at its AW, asks for its tweak and stages its W beats in
the entry's write buffer slot. At its last W beat it joins the issue order. A
full-line write takes the incremented counter in its lookup, sends its four
data blocks through the forward pipeline and its pad after them. The
ciphertext enters the memory port's write data queue and the write lane of
the MAC unit, and the MAC beat follows when the tag is ready. The entry is
free once the data and MAC beats have left, and a record of the write
completion queue keeps its B order and line hazard until both memory writes
return. A partial write first reads and verifies the line, merges its bytes in
the write slot, and then writes as above.

1.3 Unit transfers
------------------

Every transfer between units uses valid and ready, except those marked valid
only, which the receiver takes in the cycle they are valid. The types are
those of ``ade_mec_pkg``. The transfers are listed in the following table.

==================================  ============  ===========================================
Signal                              Type          Use
==================================  ============  ===========================================
ctl_state, ctl_cfg, ctl_zeroize     levels        block state, configuration, zeroize in
                                                  progress, to every unit that acts on them
ctl_xts_rk_write                    valid only    one round key of K1, K2 or KM
ctl_mac_hpow_write                  valid only    a power of H or a length-block product
ctl_tree_init_start, _flush_start   pulses        start the init or flush engine
tree_ctl_init_done, _flush_done     pulses        init or flush finished
\*_ctl_zeroized, mem_ctl_idle       levels        zeroize acknowledgements, no memory
                                                  transaction outstanding
host_ctl_err, req_ctl_err,          valid only    error events, counted and logged by the
tree_ctl_err                                      control unit
host_ctl_decerr                     pulse         a DECERR response sent
host_ctl_read_done,                 pulses        a burst's last R beat or its B taken at the
host_ctl_write_done                               host port (traffic counters)
tree_ctl_walk, _writeback, _hit     pulses        traffic counters of the tree unit
host_req_ar, host_req_aw            handshake     checked bursts in acceptance order
host_req_w                          handshake     W beats of bursts already passed on
req_host_r, req_host_b              handshake     responses in acceptance order
req_tree_lookup                     handshake     counter lookup, with or without increment
tree_req_result                     valid only    counter or walk failure, any order
req_xts_rd_job, tree_xts_job,       handshake     forward jobs in priority order: read
req_xts_wr_job                                    class, node pads, write class
xts_req_tweak_done                  valid only    tweak of an entry in the table
mem_xts_cipher                      handshake     read data beat into the inverse pipeline
xts_req_plain                       valid only    plaintext of a read beat
xts_mem_wdata, xts_mac_wr_block     valid only    ciphertext of a data job
xts_mac_pad                         valid only    pad of a context
mem_mac_rd_block                    valid only    read beat of a data line or node
tree_mac_wr_block                   handshake     node block for signing
mac_req_rd_tag, mac_req_wr_tag,     valid only    finished tags by lane and context
mac_tree_rd_tag, mac_tree_wr_tag
req_mem_rcmd, req_mem_wcmd          handshake     data and MAC reads and writes
tree_mem_rcmd, tree_mem_wcmd,       handshake     node reads and writes with their beats
tree_mem_wbeat
mem_req_rbeat, mem_req_bresp,       valid only    responses routed by ID
mem_tree_rbeat, mem_tree_bresp
mem_req_wline_sent                  pulse         one line of write data queue room back
==================================  ============  ===========================================


2 Top Level
===========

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


3 Control Unit
==============

3.1 Structure
-------------

The control unit (``ade_mec_ctl``) holds the block state, the zeroize
sequence and the lock decision, and wires five submodules. The submodules are
listed in the following table.

====================  =========================================================
Module                Contents
====================  =========================================================
ade_mec_ctl_regs      register map on the shared ``ade_axil_port``,
                      configuration, commands, interrupt, traffic counters
ade_mec_ctl_errs      error log, the nine error counters, DECERR_COUNT
ade_mec_ctl_keys      key port, K1, K2, K3 and the nonce with their loaded
                      marks and sizes, INIT admission
ade_mec_ctl_init      key setup sequence at INIT, round-key and power writes
ade_mec_ctl_aes       sequential AES encryption with its own key schedule
ade_mec_ctl_gfmul     digit-serial GF(2^128) multiplier in GCM bit order
====================  =========================================================

3.2 Registers
-------------

The register file takes the shared AXI4-Lite port as the other blocks do. A
write acts in the cycle after both of its channels have been taken, and a
read is served in the cycle its address is taken, with the data registered.
The configuration registers take a write only while the state is OFF with no
zeroize in progress, and CMD produces one pulse per set bit. ``irq`` is the
OR of IRQ_STATUS under IRQ_ENABLE, from flops.

The outcomes of a register access and an event in one cycle are those of
the interface specification. An event in the cycle of a clear is kept: an
error raised in the cycle of ERR_CLEAR is logged and counted afresh, a
traffic event in the cycle of an accepted INIT leaves its counter at 1, and
an interrupt event wins over a write-one-to-clear of its bit. A counter clear
selects after the adder, so the command decode does not feed the 32-bit
add. CNT_READS and CNT_WRITES step on ``host_ctl_read_done`` and
``host_ctl_write_done`` from the host port, in the cycle the host takes the
burst's last R beat or its B, so a read of either in that cycle returns the
count before it.

3.3 Key Store and INIT Admission
--------------------------------

Every key write is taken (``key_ready`` is high from the second cycle after
reset). A write is stored while the state is OFF with no zeroize in
progress, and otherwise dropped with a KEY error. A 128-bit key is stored
with its upper half zero and the nonce as its 128 bits. Each of K1, K2 and
K3 keeps its size, and each of the four keeps a loaded mark.

INIT is decided in the cycle its CMD write acts, and a key written in that
cycle counts for it. The rules of the following table must all hold, and a
refused INIT changes nothing but the KEY error.

=====================  ========================================================
Rule                   Implementation
=====================  ========================================================
state                  OFF, no zeroize in progress, no ZEROIZE in the same
                       write
keys loaded            the four marks, with the key written in this cycle
one size               the three sizes, with the key written in this cycle
K1 differs from K2     registered compare result, or the compare of the key
                       written in this cycle against the other one held
LINES_LOG              9 to MAX_LINES_LOG
areas                  both ends at most 2^40, no overlap
=====================  ========================================================

A K1 or K2 write is compared, as 256 bits, against the other key held, and
the result is kept in a flop. This one compare serves both the flop and an
INIT in the same cycle. The area ends are summed in 4 KiB units (29 bits)
in every cycle, from the configuration registers and two constant tables
over the 32 LINES_LOG values (the data area size and the metadata size,
rounded up to whole units). The register port leaves at least one cycle
between two writes, so the sums are current when an INIT acts, and the INIT
cycle holds only their compares. An accepted INIT clears the marks and the
traffic counters and fixes the key size shown in STATE[8] and sent on
``ctl_xts_key_256``. A dropped key write and a refused INIT in one cycle
raise two KEY errors, from a register in the next cycle.

3.4 Key Setup
-------------

The setup runs in the INIT state and uses one AES engine and one multiplier
of its own. The AES engine takes two cycles per round. The sub phase runs
the 16 S-boxes (``ade_aes_sbox``) on the state, and the mix phase runs
ShiftRows and MixColumns (``ade_aes_mix``) and adds the round key. The
S-boxes are idle in the mix phase, so they then substitute the key word of
the next round key, and its XOR chain runs in the following sub phase. A run
takes 2 x rounds + 3 cycles with its hand-over, and gives every round key in
round order, during the mix phase of its round.

The runs are made in the order of the following table. KM and H come first,
so the powers are computed while the XTS keys expand.

=========  ===================  ==============  ==============================
Run        Key                  Block           Result
=========  ===================  ==============  ==============================
KM low     K3                   D0 (nonce)      KM bytes 0 to 15
KM high    K3 (256-bit only)    D1              KM bytes 16 to 31
H          KM                   0               H, round keys to RK_KM
K1         K1                   0               round keys to RK_K1
K2         K2                   0               round keys to RK_K2
=========  ===================  ==============  ==============================

The multiplier holds its operands as GCM byte strings, so bit 127 - d is the
coefficient of x^d and a multiply by x is a right shift with a conditional
XOR of 0xE1 into the top byte. Each cycle takes 16 coefficients of the first
operand, highest first, by Horner's rule, and a product takes 8 cycles. The
six jobs (H^2, H^3, H^4, H^5, then the products of H with the length blocks
of 512 and 448 bits of additional data) each start in the cycle the previous
one ends, and each product is written to the MAC unit as it ends. Powers and
round keys are written as byte strings, byte n at bits 8n + 7 to 8n, as on
the buses.

When every run and job is done, the unit pulses ``ctl_tree_init_start`` and
wipes K1, K2, K3, the nonce, KM and H, which the block no longer needs. The
setup writes leave only in INIT with no zeroize, so none reaches a unit
that has cleared its keys.

3.5 Block State
---------------

The state moves as the specification's state table gives. INIT, FLUSH and
the tree's done pulses act in the cycle they arrive, and
``ctl_tree_flush_start`` and ``ctl_tree_init_start`` are registered pulses.
A done pulse in a state that does not wait for it is ignored.

The lock is decided from the error inputs in the cycle they arrive, for
PARENT and MEM_WRITE always and for DATA_MAC and NODE_MAC while LOCK_ON_FAIL
is 1, in INIT, READY and FLUSH. The state is LOCKED from the next cycle, and
a lock wins over an INIT or FLUSH end in the same cycle. A lock in INIT also
ends the key setup and wipes its material.

A ZEROIZE command acts in every state, and ``ctl_zeroize`` is high from the
next cycle until the state is OFF. The state is frozen from the cycle of the
command, so lock causes, done pulses, INIT and FLUSH no longer act. The
loaded marks and the key size clear with the command, and the key values,
KM, H and the engine registers one cycle later, from a register, so the
command decode drives no wide clear. ZEROIZE_DONE is set one cycle after the
four acknowledgements are all high with the unit's own wipe done, and the
state returns to OFF once ZEROIZE_DONE is due and ``mem_ctl_idle`` is high
(both can happen in one cycle).
The bound of ZEROIZE_CYCLES is counted from the cycle the command acts, so
the acknowledgements must all be high within ZEROIZE_CYCLES - 2 cycles of
``ctl_zeroize`` rising.

3.6 Errors
----------

The error events of the request unit, the tree unit and the host port are
taken into a register before they are counted and logged, so the counters
start from flops. The lock decision uses the events as they arrive. Every
error event is counted, up to three of one code from the units and two KEY
errors in one cycle, and each counter saturates at 2^32 - 1. The log takes
the first error after reset or ERR_CLEAR. Of several errors in one cycle the
lowest code is logged, and of equal codes the request unit's event, then the
tree unit's, then the host port's. The count, the log and IRQ_STATUS.ERROR
change two cycles after an event arrives, and DECERR only counts.

3.7 Timing
----------

The latencies of the unit are listed in the following table, in cycles
from the cycle of the cause.

==================================================  ============================
Figure                                              Cycles
==================================================  ============================
register read, address taken to data valid          1
register write, both channels taken to effect       1
CMD write acting to the new ``ctl_state``           1
unit error event to the lock                        1
unit error event to its count, log and ERROR bit    2
KEY cause to its count, log and ERROR bit           2
INIT command to ``ctl_tree_init_start``             103 (128-bit), 157 (256-bit)
ZEROIZE command to ``ctl_zeroize`` and the marks    1
ZEROIZE command to the key values wiped             2
last acknowledgement to ZEROIZE_DONE                1
==================================================  ============================

3.8 Reset
---------

Every flop of the unit's own modules has the asynchronous reset, key
material included.
The ready outputs are low during reset and in the first cycle after it, and
every register reads its reset value from then on.

3.9 Assertions
--------------

The checkers ``ade_mec_ctl_chk`` and ``ade_mec_ctl_init_chk`` are bound to
the unit and to its setup sequence. Their properties are listed in the
following table.

==============================  ===============================================
Property                        Checks
==============================  ===============================================
a_closed_in_reset               no ready before the reset release flop is set
a_key_always_ready              ``key_ready`` high after the release
a_state_known                   legal state codes
a_state_step                    legal transitions
a_off_by_zeroize                OFF entered only at a zeroize end
a_init_by_accept                INIT entered only by an accepted INIT
a_cfg_stable                    the configuration changes only while open
a_lock_taken, a_lock_causes     every lock cause in a live state locks
a_flush_start, a_init_start     engine start pulses in their states
a_init_only_open                INIT accepted only while open
a_cfg_settled                   no INIT in the cycle after a configuration
                                change, while the area sums catch up
a_init_clears_marks             loaded marks clear after an accepted INIT
a_init_refusal_logged           a refused INIT raises KEY
a_key_drop_logged               a dropped key write raises KEY
a_setup_in_init                 setup writes only in INIT with no zeroize
a_setup_busy_in_init            the setup runs only in INIT
a_rk_in_order                   round keys of each schedule in round order,
                                within the key size
a_hpow_once                     each power written once per INIT
a_setup_complete                all three schedules and six powers written
                                before the tree starts
a_keys_consumed                 key store empty after the setup
a_zeroize_bound                 ZEROIZE_DONE within ZEROIZE_CYCLES of the
                                command
a_zeroize_level                 ``ctl_zeroize`` follows the zeroize flop, and
                                nothing is open during a zeroize
a_zeroize_frozen                state held during a zeroize
a_zeroize_clears_marks          marks and key size cleared during a zeroize
a_zeroize_clears_keys           key values cleared from its second cycle
a_zeroize_quiet                 no setup write or engine start during a
                                zeroize
a_setup_stopped                 setup idle from the second zeroize cycle
a_acks_in_zeroize               acknowledgements only while ``ctl_zeroize``
a_host_codes, a_req_codes,      each unit reports only its own error codes
a_tree_codes
a_host_fields, a_req_fields,    line errors without node flag or level, node
a_tree_fields                   errors with the node flag and a level in
                                range, STATE with index 0
a_init_done_owed,               done pulses only after a start of their
a_flush_done_owed               engine, once, in their states, in LOCKED or
                                during a zeroize
a_start_idle                    the setup starts only when idle
a_aes_one_run, a_mul_one_job    one AES run and one multiply at a time
a_aes_done_issued               an AES result only for an issued run
a_mul_done_job,                 multiplies only inside the sequence
a_mul_in_sequence
a_done_idle                     engines idle at the end of the setup
a_cleared                       KM, H, cipher state and product zero after an
                                abort or the end
a_idle_empty                    KM and H zero while the setup is idle
==============================  ===============================================


4 Host Port
===========

4.1 Structure
-------------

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

4.2 Checks
----------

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

4.3 Flow to the request unit
----------------------------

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

4.4 Responses and zeroize
-------------------------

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

4.5 Error events
----------------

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

4.6 Assertions
--------------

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


5 Request Unit
==============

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

5.1 Request Table
-----------------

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

5.2 Issue and Hazards
---------------------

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

5.3 Reads
---------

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

5.4 Release
-----------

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

5.5 Writes
----------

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

5.6 Write Completion Queue
--------------------------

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

5.7 Locks, Zeroize and Errors
-----------------------------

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

5.8 Memories and Latency
------------------------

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

5.9 Assertions
--------------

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


6 XTS Unit
==========

6.1 Design
----------

The XTS unit (``ade_mec_xts``) holds every AES datapath of the block. A
forward pipeline computes tweaks AES(K2, i), pads AES(KM, J0) and the XTS
encryption of write data. An inverse pipeline decrypts read data beats.
Each pipeline takes one block per cycle and has two stages per round, and
neither stalls. Both pipelines read the tweak table, which holds the tweak of
every request entry. The submodules are listed in the following table.

=====================  =========================================================
Module                 Function
=====================  =========================================================
ade_mec_xts            job arbitration, ready logic, zeroize register and
                       acknowledge, result ports
ade_mec_xts_keys       round keys of K1, K2 and KM in flops
ade_mec_xts_tweaks     tweak table, ready bits, four T x alpha^j read ports
ade_mec_xts_fwd        forward pipeline: job register, whitening, 14 rounds,
                       output stages
ade_mec_xts_inv        inverse pipeline: whitening, 14 rounds, output stage
ade_mec_xts_fround     forward round: SubBytes, then ShiftRows, MixColumns and
                       AddRoundKey with the key of the block's job kind
ade_mec_xts_iround     inverse round: InvShiftRows and InvSubBytes, then
                       AddRoundKey and InvMixColumns
ade_mec_xts_isbox      inverse S-box (FIPS-197 table)
ade_mec_xts_imix       AddRoundKey and InvMixColumns
=====================  =========================================================

The forward round takes the S-box and ShiftRows/MixColumns modules of the
record engine from ``rtl/common`` (``ade_aes_sbox``, ``ade_aes_mix``). The
inverse round uses the straightforward inverse cipher of FIPS-197, with its
own inverse S-box table and InvMixColumns, rather than the equivalent inverse
cipher, so that both pipelines read the same round keys.

6.2 Round keys
--------------

The control unit writes one round key per cycle on ``ctl_xts_rk_write``
(schedule, round and key). The store holds rounds 0 to 14 of K1, K2 and KM,
5,760 flops in all, and every round position of the forward pipeline reads
its round of the three schedules and selects by the kind of the block in the
stage. The inverse pipeline reads K1 only. A write during a zeroize, or in
the cycle after one, is dropped. ``ctl_xts_key_256`` selects 14 rounds for
all three keys. It may change only while no block is in flight, and it is
registered before use.

6.3 Forward pipeline
--------------------

Jobs come from three valid/ready ports in a fixed priority: read-class jobs
(``req_xts_rd_job``), then node pads (``tree_xts_job``), then write-class
jobs (``req_xts_wr_job``). One job is taken per cycle.
``req_xts_rd_job_ready`` is high outside the cycle after a zeroize, the tree
port is ready when no read-class job is offered, and the write port when
neither of the others is. A data job on the write port also waits until the
ready bit of its entry's tweak is set, so a data job offered right after its
tweak job is held at the port until the tweak is in the table. A job of the
reserved kind is taken and dropped.

The job kind selects the key and the result port, as listed in the following
table.

======  ====  =================================  ==================================
Kind    Key   Input to round 1                   Result
======  ====  =================================  ==================================
TWEAK   K2    line index block XOR round key 0   ``xts_req_tweak_done`` and the
                                                 tweak table entry
PAD     KM    J0 XOR round key 0                 ``xts_mac_pad`` with the job's
                                                 lane and context
DATA    K1    P XOR T_j XOR round key 0          C = AES XOR T_j on
                                                 ``xts_mem_wdata`` and
                                                 ``xts_mac_wr_block``
======  ====  =================================  ==================================

T_j is the tweak of the job's entry times alpha^beat. The stages are listed
in the following table. Nr is 10 for AES-128 and 14 for AES-256.

==============  ==================================================================
Stage           Work
==============  ==================================================================
job             granted job, its key select and context
whitening       tweak table read (data jobs), XOR with the block and round key 0
round r, A      SubBytes
round r, B      ShiftRows, MixColumns (not in the last round), AddRoundKey
final           block of round Nr, selected by the key size
output          tweak table read (data jobs), XOR, result registers
==============  ==================================================================

AES-128 blocks leave after round 10, whose MixColumns is then skipped, and
rounds 11 to 14 stay empty. A job taken in cycle t gives its result in cycle
t + 2 Nr + 4, that is 24 cycles for AES-128 and 32 for AES-256. Results leave
in the order their jobs were taken, and at most one result leaves per cycle.
Data ciphertext goes to the memory port and to the write lane of the MAC unit
in the same cycle.

A tweak leaving the final stage is copied into a register of its own while
its done is raised, and it is written into the table, with its ready bit, at
the end of the cycle in which the done is sent. A data job or read beat of the
entry is taken from the following cycle.

6.4 Inverse pipeline
--------------------

A read beat on ``mem_xts_cipher`` is taken when the ready bit of its entry
is set. The request unit asks for a line's data only after the line's tweak
job was taken, so the wait is bounded by the forward latency. The whitening
stage reads T_j for the beat and XORs it and round key Nr of K1 into the
ciphertext. Round position p (1 to 14) uses K1 round key 14 - p at both key
sizes, because AES-256 blocks enter at position 1 and AES-128 blocks at
position 5. The keys therefore need no reordering. Position 14 has no
InvMixColumns.

The whitened block is written into one of two registers by the key size, one
in front of position 1 and one in front of position 5. Because an empty stage
holds zero, position 5 takes the OR of its register and the output of
position 4, and no key size select lies in front of its S-box. The output
stage reads T_j again and XORs it into the result, which leaves on
``xts_req_plain`` with the beat's context and beat number, in the order the
beats were taken. A beat taken in cycle t gives its plaintext in cycle
t + 2 Nr + 2, that is 22 cycles for AES-128 and 30 for AES-256.

6.5 Tweak table
---------------

The table holds REQ_DEPTH tweaks of 128 bits in flops, with one ready bit
each. A ready bit is cleared when a tweak job of the entry is taken (on either
request port) and set when its tweak is written. A new tweak job wins over a
tweak of the same entry written in the same cycle. The four read ports
(whitening and output of each pipeline) give T x alpha^beat. The multiply by
alpha of IEEE 1619 is a left shift of the little-endian 128-bit value with an
XOR of 0x87 into byte 0 when bit 127 was set.

The tweak is not carried through the pipelines but read again at the
output, so an entry's tweak must not be replaced while a data job or read
beat of the entry is in flight. The request unit meets this because an entry
gets a new tweak job only when it is taken by a new request, after every beat
of the previous one has left. The checker asserts it.

6.6 Zeroize
-----------

While ``ctl_zeroize`` is high, every job and read beat is taken and dropped,
and no result leaves. The keys, the tweak table with its ready bits and every
stage clear from a register of ``ctl_zeroize`` one cycle later, which keeps
the port's fanout to one flop. ``xts_ctl_zeroized`` is high from the third
cycle of the zeroize until it ends. No job is taken in the cycle after a
zeroize, because the stages still clear in that cycle.

A stage loads when a block enters or leaves it and holds zero when empty, so
no key, tweak, plaintext or pad stays behind in an idle stage.

6.7 Figures
-----------

The unit's figures are listed in the following table.

=======================================  ========================================
Figure                                   Value
=======================================  ========================================
jobs taken                               1 per cycle
read beats taken                         1 per cycle
forward latency, job to result           24 cycles (AES-128), 32 (AES-256)
inverse latency, beat to plaintext       22 cycles (AES-128), 30 (AES-256)
round keys                               3 x 15 x 128 flops
tweak table                              REQ_DEPTH x 128 flops and ready bits
zeroize acknowledge                      third cycle of the zeroize
=======================================  ========================================

6.8 Checks
----------

The checker bound into the unit checks that the job and read beat ports hold
their payload until taken, the grant order and one grant per cycle, that tree
jobs are node pads and other jobs name request entries, and that a read beat
waits at most 40 cycles for its tweak. It checks that a tweak job never
replaces a tweak that a block in flight still needs, that every tweak done,
data block and plaintext matches a job or beat in flight, and that data jobs
and read beats are taken only with their tweak ready. It also checks that at
most one forward result leaves per cycle and both data copies agree, that the
key size holds while blocks are in flight, that round-key writes avoid a
zeroize, that the two entries of the inverse rounds never meet, and that
after the acknowledge every key, tweak and stage is clear and no result
leaves. A checker bound into every round checks that an empty stage holds
zero in its state and side fields and that a zeroize empties it.


7 MAC Unit
==========

7.1 Design
----------

The MAC unit (``ade_mec_mac``) computes the GMAC tags of data lines and
nodes. It has two GHASH lanes of the same design (``ade_mec_mac_lane``). The
read lane serves line reads and node fetches, and the write lane serves line
writes and node write-backs. Each lane multiplies one block by one power of H per cycle
and keeps one accumulator per context, so the blocks of many lines and nodes
can arrive interleaved and in any order.

A tag over four blocks A_0 to A_3 of additional data is

   A_0 H^5 + A_1 H^4 + A_2 H^3 + A_3 H^2 + L H + pad

in GF(2^128), where L is the length block (512 bits of additional data for a
line, 448 for a node) and the pad is AES(KM, J0) from the XTS unit. Every
block is therefore multiplied independently by H^(5 - j), with j its beat,
and the products, the pad and the length-block product L H are added into
the context. The control unit writes H^2 to H^5 and the two products L H on
``ctl_mac_hpow_write``, and they are held in six registers of 128 bits.

GCM keeps the coefficient of x^0 in the top bit of byte 0. The multiplier
works with bit i holding x^i, so every byte is bit-reversed on the way in
(blocks, powers, pads) and on the way out (accumulators), which costs only
wiring. The powers and length products are held as written.

7.2 Contexts
------------

A context is named by ``ctx``. With ``ctx[TAG_W]`` clear it is the data line
of request entry ``ctx[TAG_W-1:0]``, and with it set it is the node of walk or
write-back slot ``ctx[TAG_W-1:0]``. The contexts of each lane are listed in
the following table.

==========  ====================  ==================  ======================
Lane        Data contexts         Node contexts       Tag ports
==========  ====================  ==================  ======================
read        REQ_DEPTH             WALKS               ``mac_req_rd_tag``,
                                                      ``mac_tree_rd_tag``
write       REQ_DEPTH             WB_DEPTH            ``mac_req_wr_tag``,
                                                      ``mac_tree_wr_tag``
==========  ====================  ==================  ======================

Each context has a 128-bit accumulator, a mask of the beats that have been
added and a pad flag. A context finishes when all four beats and its pad have
been added, in any order. Its tag is then sent and the context is emptied for
its next use. A context must finish before it is used again. A producer that
abandons a line or node after an error must still send its remaining beats
and its pad, because otherwise only a zeroize empties the context.

The read lane takes every beat on ``mem_mac_rd_block``. The write lane takes
``xts_mac_wr_block``, which cannot wait, and otherwise ``tree_mac_wr_block``,
whose ready is low in every cycle in which the XTS unit sends a block. Pads
arrive on ``xts_mac_pad`` and go to the lane named in them. Bytes 56 to 63 of
a node (bytes 8 to 15 of beat 3) are zeroed before the multiply.

7.3 Lane pipeline
-----------------

The stages of a lane are listed in the following table.

=====  ===================================================================
Stage  Work
=====  ===================================================================
0      node byte mask, bit reversal, power H^(5 - j) by beat, operand
       registers
1      partial products of the multiplier (``ade_ghash_mul`` of
       ``rtl/common``, four groups of 32 rows)
2      combine and reduce, product register
3      accumulator update: product, and pad when one arrives for the
       context, XORed in
4      finish: the lowest-numbered finished context (data contexts
       first), its accumulator bit-reversed and XORed with L H, tag
       register
=====  ===================================================================

A pad is added to its accumulator in the cycle it arrives, without its own
register. A product and a pad may meet in one accumulator in the same cycle.
The finish takes one context per cycle in each lane, through a one-hot pick
and an AND-OR read of the accumulators. The two tag ports of a lane share one
register, and ``ctx[TAG_W]`` of the finished context selects which valid is
raised. A context needs four blocks, so at most one context finishes per four
blocks of a lane and the finish keeps up. Unless lower-numbered contexts
finish in the same cycles, the tag leaves five cycles after the last block of
its context, or two cycles after its pad if the pad is last.

7.4 Zeroize
-----------

While ``ctl_zeroize`` is high, every power register, accumulator, beat mask,
pad flag and pipeline register is cleared, the inputs are dropped and no tag
leaves. ``mac_ctl_zeroized`` is high from the fourth cycle of the zeroize
until it ends, after the multiplier's partial-product registers have also
been cleared by the empty operand stage.

7.5 Figures
-----------

The unit's figures are listed in the following table.

=======================================  ========================================
Figure                                   Value
=======================================  ========================================
blocks per lane                          1 per cycle
tag after the last block                 5 cycles at the least
tag after a last pad                     2 cycles at the least
read lane accumulators                   (REQ_DEPTH + WALKS) x 128 flops
write lane accumulators                  (REQ_DEPTH + WB_DEPTH) x 128 flops
powers and length products               6 x 128 flops
zeroize acknowledge                      fourth cycle of the zeroize
=======================================  ========================================

7.6 Checks
----------

The checker modules bound into the unit check that ``tree_mac_wr_block``
holds its payload until taken and gives way to the XTS unit, that tree blocks
name node contexts and XTS blocks data contexts, that node contexts are in
range for their lane, that every beat and pad is added to a context once per
use and never to a finished context, that the finish picks one finished
context, that no finished context waits more than twice the lane's context
count, that an empty context holds a zero accumulator, and that after the
acknowledge the powers and all lane state are clear and no tag leaves.


8 Tree Unit
===========

8.1 Design
----------

The tree unit ``ade_mec_tree`` holds the metadata cache, runs the walks that
fetch and check missing nodes, writes evicted and flushed nodes back, and
holds the root counters. Every operation on the cache passes one operation
pipeline, so the tag flops and the node RAM see at most one change of each
kind per cycle, and the ordering rules of the cache reduce to the order of
operations in that pipeline. The submodules are listed in the following
table.

=========================  ==============================================================
Module                     Contents
=========================  ==============================================================
ade_mec_tree               operation arbiter, pad job register, error gating, zeroize
                           acknowledge
ade_mec_tree_pipe          operation pipeline, node RAM, forwarding, counter increment,
                           results
ade_mec_tree_tags          per-entry tags and flags, tag compare, allocation and
                           eviction, victim and flush search
ade_mec_tree_walk          walk table, in-fetch tags, node reads, pads, node check
ade_mec_tree_park          lookups waiting on a walk, replays and failure results
ade_mec_tree_wb            write-back slots, root counters, signing, node writes
ade_mec_tree_init          level bases, init engine, flush engine
ade_mec_tree_pkg           operation, claim and miss types
=========================  ==============================================================

8.2 Metadata cache
------------------

The cache has META_ENTRIES entries. The tag of an entry is its level and node
index. Valid, reserved (taken by a fetch in flight), dirty, the pin count, the
child count, the parent entry and a top flag (the parent counter is a root
counter) sit in flops. The eight counters of each node sit in one RAM word of
448 bits behind ``ade_ram_1r1w``. The node MAC is not stored, because a node is
signed anew whenever it is written back.

The parent entry is recorded when a node is inserted. A cached node keeps its
parent cached, because the parent's child count stays above zero, so the
record holds as long as the child is cached and an eviction needs no tag
compare to find the parent.

8.3 Operation pipeline
----------------------

The pipeline takes one operation per cycle from a round-robin arbiter over
the walks, the parked lookups, the write-back slots, the flush engine and the
request port, so parent increments, walks and lookups all make progress.
``req_tree_lookup_ready`` is the arbiter's answer for the request port as if
it were requesting, so it depends on registered state only. The stages are
listed in the following table.

=====  =====================================================================
Stage  Work
=====  =====================================================================
C0     Tag compare over every valid entry and every in-fetch tag. Pin on a
       hit or a named entry. Allocation, eviction and flush checks, slot
       claim.
C1     RAM read. Misses and compare results go to the walks. Forwarding
       selects for C2.
C2     RAM data, or the words of the write in C4 or of the write of the
       previous cycle when they name the entry, the newer first.
C3     The words of the write now in C4 when it names the entry. Counter
       select, increment and limit check. Copy into a write-back slot.
C4     RAM write, dirty bit, unpin, child counts and insert. Results.
=====  =====================================================================

The RAM is written as whole 448-bit words, so an update reads the node,
replaces one counter and writes the node back, and forwarding works on whole
words. Every operation that carries words (a lookup hit, a parent increment,
a parent counter read, a copy and an insert) is a forwarding source, whether
or not it writes, because its words are the entry's newest. A lookup hit
returns its result 5 cycles after its handshake.

The operations are listed in the following table.

=========  ===================  =============================================
Operation  Source               Effect
=========  ===================  =============================================
LOOKUP     request port, park   level-0 compare, and on a hit a read (with
                                incr, an increment) of the line counter
FAIL       park                 failure result of a lookup whose walk failed
WALK       walk                 compare of an ancestor on the way up
FIND       walk                 compare of the next node on the way down, a
                                miss setting the walk's in-fetch tag
ALLOC      walk                 take a free entry, or evict the victim
READ       walk                 read the parent counter of a fetch
INSERT     walk                 write a checked node into its entry
UNPIN      walk                 release a pin held by a walk
PARENT     write-back slot      increment the parent counter of a written
                                back node
FLUSH      flush engine         copy a dirty entry into a slot, mark it clean
=========  ===================  =============================================

A line counter at CTR_MAX is not incremented. The lookup returns
TREE_COUNTER and leaves the node unchanged.

8.4 Pins and child counts
-------------------------

A pin counts a reason for an entry to stay. LOOKUP (read or increment) and
PARENT pin their entry in C0 and unpin it in C4, where the RAM write and the
dirty bit land, so an entry with an update in flight is never a victim. A
walk holds one pin on the deepest node it has reached: taken by a compare
hit or set by the insert, moved down by the next insert, and released by an
UNPIN when the walk ends. Pins rise in C0 and fall in C4 only.

The child count of an entry counts its cached children and its children in a
write-back slot whose parent increment has not yet been written. An insert
raises it in C4, a clean eviction lowers it in C0, and the PARENT operation
of an eviction lowers it in C4 with the incremented counter. An entry is a
victim only when it is valid, unpinned and childless and, when dirty, a
write-back slot is free. A free entry is taken first. Otherwise the victim
is the first such entry at or after a round-robin pointer. The candidate is
searched every cycle into a register and checked again in C0, where no other
operation runs in that cycle.

8.5 Walks
---------

A LOOKUP that misses, or finds its level-0 node in fetch, joins the walk whose
target is that node, or takes an idle walk, or is parked until a walk is
idle. A failed or ending walk takes no new lookups. The walk states are
listed in the following table.

=======  ====================================================================
State    Work
=======  ====================================================================
UP       WALK compare of the ancestor at level m, from level 1 upward. A hit
         pins the ancestor. A miss of the top node takes the root counter.
DOWN     FIND compare of the next node. A hit (fetched meanwhile by another
         walk) moves the pin down. A miss sets the in-fetch tag.
WAIT     The node is in fetch by another walk. Compare again when its
         in-fetch tag clears.
HOLD     Wait while the node is in the write-back table.
ALLOC    Take an entry for the fetch, reserved until the insert.
FETCH    Node read, READ of the parent counter, pad job on the read lane,
         four beats into the walk's staging buffer and tag compare.
INSERT   INSERT operation. The in-fetch tag clears as the entry becomes
         valid.
DONE     The parked lookups replay through the pipeline and hit the pinned
         level-0 node.
FAIL     The parked lookups get TREE_NODE_MAC or TREE_MEM_READ with the
         level.
RELEASE  UNPIN of the walk's pin, then idle.
=======  ====================================================================

A compare takes two cycles from request to result, so a walk looks up one
level every two cycles. Because the in-fetch tags take part in every compare
and a FIND miss sets the tag at the end of the cycle of its compare, two
walks never fetch the same node, and a node is never cached twice. A walk
that waits (WAIT, HOLD) holds no entry.

The fetch waits for every beat and the tag, even after an error beat, so the
MAC context of its slot is complete before the slot is used again. Walk w
reads with memory ID slot w and MAC context {1, w}. Node bytes 0 to 55 are
kept, and bytes 56 to 62 are compared with bits 55:0 of ``mac_tree_rd_tag``.
A failed fetch frees its entry and leaves the node uncached.

8.6 Write-back
--------------

The write-back table has WB_DEPTH slots of a node tag, its address, 448 bits
of counters and the MAC. A slot is claimed in C0 by the eviction of a dirty
entry or by a FLUSH, or by the init engine. The slot states are listed in the
following table.

=======  ====================================================================
State    Work
=======  ====================================================================
FILL     Wait for the copy from C3 and the new parent counter (a PARENT
         operation, or the root counter incremented in place).
SIGN     Pad job on the write lane and four blocks on
         ``tree_mac_wr_block``, then wait for ``mac_tree_wr_tag``.
SEND     Write command with a free write ID. The beats follow in command
         order.
WAIT     Wait for the B of a write-back. The node's tag stays in the table
         until then.
DRAIN    Wait for the beats of an init write, then free the slot.
STUCK    The parent counter was at CTR_MAX.
=======  ====================================================================

A parent counter at CTR_MAX is not incremented. The slot raises PARENT and
stays until a zeroize. Slot s signs with MAC context {1, s}. A node write
takes the first free of the 2^SLOT_W write IDs (the ``slot`` field of
``tree_mem_wcmd``) and holds it until its B, which the ID leads back to its
slot. A B with an error raises MEM_WRITE with the node of its ID. The tree unit raises only
these two errors on ``tree_ctl_err``. A fetch failure reaches the request unit
as the status and level of each failed lookup's result, and the request unit
raises it per request.

8.7 Init and flush
------------------

The level bases are computed from the configuration in registers. Level m
starts at META_BASE + 8N plus 2^(LINES_LOG + 6 - 3m) times 1 + 8 + ... +
8^(m-1), a pattern of ones every third bit, so a shift and an add give it.
The init engine clears the cache, the walks and the root counters, then
claims one slot per node, level 0 first, with zero counters and parent
counter zero. ``tree_ctl_init_done`` pulses when every slot is free and
every write ID has had its B.

An init slot is held from its claim through its pad and tag until its beats
have left, about 45 cycles with an AES-256 pad, and a write ID from the
command to the B. With a memory of 64 cycles, every channel ready and a tag
36 cycles after its pad job, the testbench measures 8.7 cycles per node at
the default build (8 write IDs) and 17.4 at the minimum build (4 write IDs),
with the first node write 54 cycles after ``ctl_tree_init_start``. One node
every 4 cycles needs about 18 write IDs and 12 write-lane MAC contexts in
flight.

The flush engine waits for ``req_tree_idle``, idle walks, an empty park, an
empty pipeline and free slots. For each level from 0 upward it issues FLUSH
for every dirty entry of that level, one at a time, then waits until no slot
is still waiting for its parent counter, so the parents are dirty before
their level is searched. ``tree_ctl_flush_done`` pulses when every slot is
free after the top level.

8.8 LOCKED and zeroize
----------------------

In LOCKED and during a zeroize the unit issues no node read or node write
command, and raises no error. Beats owed by an accepted write command are
still sent. While ``ctl_zeroize`` is high the walks, the parked lookups, the
pipeline, the cache flags, the root counters and the slots are held clear,
except that a slot whose beats are owed keeps them until they have left.
``tree_ctl_zeroized`` rises in the second cycle of the zeroize. The node RAM
is not cleared, because no entry is then valid.

8.9 Events
----------

``tree_ctl_walk`` pulses when a miss takes an idle walk, ``tree_ctl_hit`` when
a lookup from the request port hits (replays are not counted), and
``tree_ctl_writeback`` when the write command of an eviction or a flush is
taken (init writes are not counted).

8.10 Checker
------------

The checker ``ade_mec_tree_chk`` is bound into ``ade_mec_tree`` and reads the
cache flags and the slots by their hierarchical names. Its assertions are
listed in the following table.

===========================  =================================================
Assertion                    Rule
===========================  =================================================
a_job_hold, a_block_hold,    valid held until ready and payload stable on the
a_rcmd_hold, a_wcmd_hold,    pad job, MAC block, node read, node write and
a_wbeat_hold                 beat outputs (commands outside LOCKED and
                             zeroize)
a_no_memory_in_locked        no node command valid in LOCKED or zeroize
a_lookup_once,               no lookup on a tag with a result due, and no
a_result_once                result for a tag without one
a_unique_tags                no two valid entries share a tag
a_unique_fetch               no valid entry and no two walks share an
                             in-fetch tag
a_inclusive                  the parent entry of every valid entry below the
                             top is valid and holds the parent's tag
a_child_counts               every child count equals its valid children
                             plus its slots waiting for the parent increment
a_pin_child_bounds           no pin count reaches 15 and no child count
                             exceeds 8
a_unique_writebacks          no two busy slots hold one node
a_evict_free                 a victim is valid, unpinned and childless
a_no_fetch_in_writeback      a node read never names a node in the
                             write-back table
a_write_id_free,             a write command takes a free write ID, and a
a_write_response_due         B answers a write ID in use
===========================  =================================================

8.11 Testbench
--------------

The unit testbench (``dv/mec/unit/tree``) drives ``ade_mec_tree`` alone in
Verilator. It plays the request unit, the XTS and MAC units (node tags by
OpenSSL GCM from the J0 of each pad job and the blocks the unit sent or the
memory returned), the memory port (a node image with random latency,
completion order, beat interleaving, backpressure and error injection) and
the control unit. Its own model of the tree holds every line counter and
every parent counter. Each result, each pad job's counter and every node
written is checked against the model, and after each flush every node of the
image is checked against the model's counters and its MAC. A fetch is
expected to fail exactly when the memory returned an error beat or the node
in memory differs from the last node written in bytes 0 to 62. The tests are
listed in the following table.

===========================  =================================================
Test                         Case
===========================  =================================================
tree_init_image              INIT at 2, 4 and 8 roots, every node once, and
                             the init rate with a 64-cycle memory
tree_hits                    sequential lookups that fit the cache
tree_forwarding              back-to-back increments of the lines of a node
tree_shared_parent_fetch     lines 0, 8, 16, ... right after INIT, writes,
                             flush and image check
tree_forwarding_gap          increments of one line with gaps of zero, one
                             and two cycles, then a read and a flush
tree_fetch_after_writeback   a node evicted dirty and needed again at once
tree_parent_kept             thrash with every level-0 node dirty
tree_evict_pinned            a write stream on one node while walks evict
tree_thrash                  random lines over a region far larger than the
                             cache
tree_roots                   regions of 2, 3 and 3 levels with 8, 2 and 4
                             roots, whose top nodes are written back often
tree_sequential_writes       a sequential write stream with a walk on every
                             eighth line
tree_backpressure            tight handshakes and memory latency up to 300
tree_node_mac                flipped bytes in nodes of every level, byte 63
                             included
tree_mem_read                error beats on node reads at every level
tree_counter_limit           a line counter one below CTR_MAX
tree_parent_limit            a parent counter at CTR_MAX, PARENT, zeroize
tree_mem_write               a node write answered with an error, zeroize
tree_zeroize                 zeroize in the middle of traffic, then a new
                             region
===========================  =================================================


9 Memory Port
=============

9.1 Structure
-------------

The memory port (``ade_mec_mem``) is the AXI4 master of the block. It turns
the read and write commands of the request unit and the tree unit into INCR
bursts of 16-byte beats, sends the W beats in AW order, and routes every R
beat and B by its ID. AR, AW and W leave from registers, R enters through a
skid buffer and B through a register. The storage is listed in the following
table.

=============  ============================================================  ==========
Part           Contents                                                      Size
=============  ============================================================  ==========
AR register    ID, address, len of the next read                             1
AW register    ID, address, len, and the W order entry of the next write     1
u_w_order      ``ade_fifo`` of W order entries: kind, and the beat and        8
               strobes of a MAC write
u_wdata        ``ade_fifo`` of ciphertext blocks from the XTS unit           32 blocks
W register     beat, strobes, last and kind of the next W beat               1
u_r_skid       R beat parked while its tweak is missing                      1
B register     ID and response of the last B                                 1
beat counts    2-bit beat number per data ID and per node ID                 REQ_DEPTH
                                                                             + 2^SLOT_W
=============  ============================================================  ==========

9.2 IDs and bursts
------------------

Every ID is {kind, index} with the kind of ``mem_kind_e`` and the index the
request tag or the tree slot. The transactions are listed in the following
table.

==========  =====  ===============================  ===============================
Kind        len    Address                          W beats
==========  =====  ===============================  ===============================
DATA        3      command address                  4 blocks of ``u_wdata``, all
                                                    strobes
MAC         0      command address rounded down to  the command's beat and strobes
                   16 bytes
NODE        3      command address                  4 beats of ``tree_mem_wbeat``,
                                                    all strobes
==========  =====  ===============================  ===============================

The request unit gives a MAC command the address META_BASE + 8i. The port
rounds it down to the beat, and the checker takes address bit 3 of a read
command, or the strobes of a write command, as the half of the beat that the
transaction covers.

9.3 Arbitration
---------------

The plan sets no priority between node reads and request reads, so node
reads go first on AR and write-backs go first on AW. Every request behind a
walk waits for its node read, and a fetch may wait for the entry a write-back
frees. Neither starves the request unit, because a walk has at most one node
read in flight and the write-back table holds WALKS + 2 nodes. A command is
taken when the address register is free or leaves in the same cycle, and only
in INIT, READY or FLUSH with no zeroize in progress.

9.4 W order
-----------

The AW register also holds the W order entry of its write. The entry enters
``u_w_order`` in the first cycle the AW is offered, not at its handshake, so
W beats never wait for ``mem_awready`` and the first beat can be offered two
cycles after the AW. The write enable of the queue comes from a flop behind
the AW load, to keep the load off the queue's input path. An AW is loaded
only while fewer than MEM_WQ_LINES AWs owe W beats, counted from the load to
the last W beat, so the queue never overflows. The W
register loads the next beat of the head entry when its source has one: the
data queue for DATA, the tree unit for NODE, and the entry itself for MAC.
``mem_req_wline_sent`` pulses one cycle after the last beat of a DATA burst
has been sent.

Once the block is LOCKED or OFF, or a zeroize is in progress, the port stops
waiting for write data: the beats still owed by offered AWs leave with zero data
and no strobes, the data queue is drained, and ``tree_mem_wbeat_ready`` is
high. The data of those writes may never come, and a write without all its
beats would leave its B, and with it ``mem_ctl_idle``, waiting for ever. The
memory image is not defined after a lock or a zeroize.

9.5 R and B routing
-------------------

``mem_rready`` is the skid buffer's ready, a flop. A beat at the skid output
is routed by its kind in one cycle, as listed in the following table.

==========  ================================================================
Kind        Outputs
==========  ================================================================
DATA        ``mem_xts_cipher`` (valid/ready, ctx = {0, tag}), and with it
            ``mem_mac_rd_block`` (ctx = {0, tag}) and ``mem_req_rbeat``
MAC         ``mem_req_rbeat``
NODE        ``mem_tree_rbeat`` and ``mem_mac_rd_block`` (ctx = {1, slot})
==========  ================================================================

A DATA beat waits at the skid output while the XTS unit is not ready, and
the next beat from memory is parked in the skid buffer, so ``mem_rready``
falls only behind a waiting data beat. Beats of one ID arrive in order, so
the beat number is a 2-bit count per ID, cleared by the last beat. A beat
with a response other than OKAY carries ``error``. B is taken in every cycle
after reset, registered and sent to the request unit (DATA and MAC) or the
tree unit (NODE). During a zeroize every R beat and B is taken and dropped,
so a data beat offered to the XTS unit is withdrawn when a zeroize starts.

9.6 Idle
--------

``mem_ctl_idle`` is high when the AR and AW registers are empty, no read is
outstanding from its AR until its last beat has left the skid buffer, no
write is outstanding from its AW until its B, and the B register is empty.
The counts are 8 bits wide.

9.7 Assertions
--------------

The checker ``ade_mec_mem_chk`` holds the following assertions.

===================  ==========================================================
Assertion            Property
===================  ==========================================================
a_ar_hold,           AR, AW and W stay valid and stable until ready
a_aw_hold, a_w_hold
a_ar_shape,          size 16 bytes, INCR, len 0 for MAC and 3 otherwise, no
a_aw_shape           reserved kind
a_bready             ``mem_bready`` is high in every cycle after reset
a_rready_data        ``mem_rready`` is low only behind a data beat
a_rready_zeroize     ``mem_rready`` is high from the second cycle of a zeroize
a_rready_bound       ``mem_rready`` is never low for 64 cycles in a row
a_cipher_hold        a data beat offered to the XTS unit stays until taken,
                     unless a zeroize starts
a_wdata_room         the data queue has room for every block the XTS unit
                     sends
a_issue              no AR or AW is loaded outside INIT, READY and FLUSH or
                     during a zeroize
a_wbeat_hold         a node beat offered by the tree unit stays until taken
a_order_read         no AR covers bytes of an outstanding write
a_order_write        no AW covers bytes of an outstanding read or write
a_mac_strobes        a MAC write strobes exactly one half of its beat
a_ar_id_free,        no ID is reused while a transaction with it is
a_aw_id_free         outstanding
a_w_after_aw         every W beat belongs to an offered AW, in offer order,
                     with WLAST on its last beat
a_w_no_aw_wait       the W order entry of an AW is present 1 cycle after the
                     AW is first offered, whether or not AWREADY has been seen
a_w_offer            a W beat whose data is present is valid in the next cycle
a_w_abandon          a W beat loaded after a lock or a zeroize has no strobes
a_r_known,           the memory answers only outstanding IDs, with len + 1
a_b_known            R beats and RLAST on the last, and B after the last W
                     beat
a_idle               ``mem_ctl_idle`` implies no outstanding transaction
===================  ==========================================================

A transaction is outstanding from its address handshake until its last R beat
or its B. The checker keeps the byte range of every outstanding transaction
by ID in 8-byte granules: 64 bytes for DATA and NODE, 8 bytes for MAC.
