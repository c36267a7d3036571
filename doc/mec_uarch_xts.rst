XTS Unit
========

Design
------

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

Round keys
----------

The control unit writes one round key per cycle on ``ctl_xts_rk_write``
(schedule, round and key). The store holds rounds 0 to 14 of K1, K2 and KM,
5,760 flops in all, and every round position of the forward pipeline reads
its round of the three schedules and selects by the kind of the block in the
stage. The inverse pipeline reads K1 only. A write during a zeroize, or in
the cycle after one, is dropped. ``ctl_xts_key_256`` selects 14 rounds for
all three keys. It may change only while no block is in flight, and it is
registered before use.

Forward pipeline
----------------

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

Inverse pipeline
----------------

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

Tweak table
-----------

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

Zeroize
-------

While ``ctl_zeroize`` is high, every job and read beat is taken and dropped,
and no result leaves. The keys, the tweak table with its ready bits and every
stage clear from a register of ``ctl_zeroize`` one cycle later, which keeps
the port's fanout to one flop. ``xts_ctl_zeroized`` is high from the third
cycle of the zeroize until it ends. No job is taken in the cycle after a
zeroize, because the stages still clear in that cycle.

A stage loads when a block enters or leaves it and holds zero when empty, so
no key, tweak, plaintext or pad stays behind in an idle stage.

Figures
-------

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

Checks
------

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
