Control Unit
============

Structure
---------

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

Registers
---------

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

Key Store and INIT Admission
----------------------------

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

Key Setup
---------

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

Block State
-----------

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

Errors
------

The error events of the request unit, the tree unit and the host port are
taken into a register before they are counted and logged, so the counters
start from flops. The lock decision uses the events as they arrive. Every
error event is counted, up to three of one code from the units and two KEY
errors in one cycle, and each counter saturates at 2^32 - 1. The log takes
the first error after reset or ERR_CLEAR. Of several errors in one cycle the
lowest code is logged, and of equal codes the request unit's event, then the
tree unit's, then the host port's. The count, the log and IRQ_STATUS.ERROR
change two cycles after an event arrives, and DECERR only counts.

Timing
------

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

Reset
-----

Every flop of the unit's own modules has the asynchronous reset, key
material included.
The ready outputs are low during reset and in the first cycle after it, and
every register reads its reset value from then on.

Assertions
----------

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
