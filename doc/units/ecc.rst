ECC datapath (``rtl/ecc/``)
===========================

.. contents::
   :local:

Function
--------

The ECC unit protects every DRAM beat with a single-error-correcting, double-error-detecting
(SECDED) code on the sideband check lanes, and folds the granule's DRAM address and the beat index
into the check bits, so that data read from the wrong row, column, bank or rank, or a beat delivered
in the wrong position, decodes as uncorrectable. It has two fixed-latency pipelines:

* encode, on the DFI write path: write data from the write data SRAM (``elb_wrd_t``) to the coded
  burst with byte masks (``elb_wrd_coded_t``), ``ELB_ENC_LAT`` = 1 register stage;
* decode, on the DFI read path: raw burst (``elb_rd_raw_t``) to the corrected granule for the
  return buffers (``elb_rd_fill_t``), ``ELB_DEC_LAT`` = 2 register stages (stage 1: the syndrome
  of every beat, with the address folding; stage 2: correct, classify and log), with the CE/UE
  fault pulses and the ECC log record.

It also holds the patrol scrubber (``elb_ecc_scrub``), which walks a programmed range of granules
with reads of the lowest priority, and the error log (``elb_ecc_log``), which keeps the first and
the last error record, counts per error class and the unit's interrupts. Beside them, the
read-modify-write merge pipeline (``elb_ecc_rmw``) merges the decoded line of a read-modify-write
read with the new bytes of its write's slot, and the write-back queue (``elb_ecc_wb``) keeps the
corrected lines of up to four correctable reads until the write-back requester has written each
into a slot and offered it to the write pool (section "Read-modify-write merge", "Write-back of
corrected data").

Modules
~~~~~~~

=================  ================================================================================
module             function
=================  ================================================================================
``elb_ecc_pkg``    the code: H-matrix columns as constant functions, fold columns, poison pattern,
                   ``fold_check`` (address and beat contribution to the check bits), the
                   elaboration check of the code
``elb_ecc_enc``    combinational encoder of one beat: data, fold contribution and poison in, 8 check
                   bits out. Used by the write path and by decode stage 1 (the syndrome is the
                   recomputed check bits XOR the received ones)
``elb_ecc_cor``    combinational correction of one beat from its data and registered syndrome
                   (decode stage 2): single-error correction, CE/UE
``elb_ecc_dec``    the two decode stages of one beat without the register between them
                   (``elb_ecc_enc`` for the syndrome, ``elb_ecc_cor``): a beat decoded in one
                   cycle, for the merge unit testbench
``elb_ecc_dpipe``  the two-stage decode pipeline of a granule: stage 1 the 8 syndromes with the
                   address fold, stage 2 correction, granule class, error class, fault pulses
                   and the log record, and the self-test's decode result
``elb_ecc``        the unit: 8 encoders (one per beat) with the encode register and masks, the
                   decode pipeline, the write-data error injection, the inputs of the boot
                   self-test, the merge pipeline and the write-back capture
``elb_ecc_bist``   ECC boot self-test sequencer: drives the encoder and decoder inputs of
                   ``elb_ecc`` with known patterns and injected errors, checks the results
``elb_ecc_scrub``  patrol scrubber: address walk, read rate, reads in flight, pass and error counts
``elb_ecc_log``    error log: first and last record, class counts, interrupt status and enable
``elb_ecc_rmw``    read-modify-write merge pipeline: arming per slot, the decoded-line FIFO, the
                   slot read through the data buffers' merge port, the per-byte merge, the merged
                   write and the merge-done event to the transaction scheduler
``elb_ecc_wb``     write-back queue: the corrected lines and addresses of up to ``ELB_WB_DEPTH``
                   correctable port or scrub reads, the in-flight write check, the slot requests,
                   data writes and offers of the write-back requester, the count of lost ones
=================  ================================================================================

Codes
-----

==================  =====================  =====================
item                ``vision_main``        ``dashcam_lite``
==================  =====================  =====================
code per beat       (72,64)                (40,32)
data bits ``W``     64                     32
check bits          8                      8
beats per burst     8                      8
fold bits           31 (28 address + 3)    30 (27 address + 3)
==================  =====================  =====================

Beat layout (the same on DFI and in ``elb_wrd_coded_t`` / ``elb_rd_raw_t``): beat ``b`` (0 to 7, the
beat's position in the BL8 burst, beat 0 first) occupies ``data[b*(W+8) +: W+8]`` with the data bits
in the low ``W`` bits and the 8 check bits above them. In the granule (``elb_wrd_t.data``,
``elb_rd_fill_t.data``) beat ``b`` is ``data[b*W +: W]`` and its strobes are
``strb[b*W/8 +: W/8]``.

Code construction
-----------------

Check bit ``i`` (``i`` = 0 to 7) of a beat is

::

   check[i] = XOR over j of (H_d[j][i] & d[j])  XOR  fold[i]  XOR  (poison ? P[i] : 0)
   fold     = XOR over k of (H_f[k] & f[k])

where ``H_d[j]`` is the 8-bit column of data bit ``j``, ``H_f[k]`` the column of fold bit ``k``, and
``f`` the fold vector of the beat. The column of check bit ``i`` is the unit vector ``1 << i``.
The syndrome of a received beat ``(d', c')`` read for fold vector ``f`` is
``s = H_d * d' XOR c' XOR fold(f)``.

The fold space
~~~~~~~~~~~~~~

Define the 6-dimensional subspace of 8-bit vectors

::

   S = { v : v[7] == v[6]  and  v[7] == (v[0] ^ v[1] ^ v[2] ^ v[3] ^ v[4] ^ v[5]) }

``S`` has 64 elements: 32 of odd weight (``v[7] = v[6] = 1``, odd parity on ``v[5:0]``, weights 3, 5
and 7) and 32 of even weight (``v[7] = v[6] = 0``, even parity on ``v[5:0]``, including zero). No
unit vector lies in ``S``. Every fold column is taken from ``S`` and every data and check column
from outside ``S``; since ``S`` is closed under XOR, every syndrome caused by an address difference
alone lies in ``S`` and can never equal a data or check column.

Data columns (``H_d``)
~~~~~~~~~~~~~~~~~~~~~~

The data columns are odd-weight vectors of weight 3 or more outside ``S``: 50 of weight 3, 36 of
weight 5 and 2 of weight 7 qualify. They are chosen one after the other, for data bit 0 first: at
each step the candidate of the lowest weight still available, and among those the one whose rows
carry the smallest sum of the current row loads (the number of columns already chosen with a 1 in
that row), ties to the lowest value. The (40,32) code uses the first 32 columns of the (72,64) code.
The RTL computes the list by this rule in the constant function ``elb_ecc_pkg::data_cols``; the
table below is its result (hexadecimal, bit 7 = check row 7).

::

   data bits  0.. 7:  07 38 43 8C 70 83 1C 61
   data bits  8..15:  86 58 A1 0E B0 45 1A 62
   data bits 16..23:  85 68 91 16 A8 46 19 64
   data bits 24..31:  89 32 49 92 A4 4A 15 A2
   data bits 32..39:  4C 31 51 8A 25 52 2C 94
   data bits 40..47:  0B 54 23 98 26 29 0D 13
   data bits 48..55:  2A 34 4F B3 7C 8F 73 BC
   data bits 56..63:  57 AB 5D AE 75 BA 5B A7

Row loads (data bits per check bit, rows 0 to 7): (72,64): 30 30 29 29 29 29 22 22;
(40,32): 12 13 12 12 12 12 11 12. All 72 (or 40) columns are distinct, nonzero and of odd weight,
so the code is a Hsiao SECDED code: every single error has the syndrome of its column and every
double error an even-weight nonzero syndrome.

Fold vector and fold columns (``H_f``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fold vector of beat ``b`` of a granule at DRAM address ``a`` (``elb_dram_addr_t``, packed as
``{rank, bg, ba, row, col}`` with ``col`` the granule column, DRAM column bits [9:3]) is
``f = {a, b[2:0]}``: fold bits 0 to 2 are the beat index, fold bit ``3 + n`` is bit ``n`` of the
packed address (``vision_main``: bits 3 to 9 column, 10 to 25 row, 26 and 27 BA, 28 and 29 BG, 30
rank; ``dashcam_lite``: 3 to 9 column, 10 to 25 row, 26 and 27 BA, 28 BG, 29 rank, which is always
0 with one rank).

Fold column ``k`` for ``k`` < 31 is the ``k``-th odd-weight element of ``S`` in increasing order,
leaving out ``FE``, which is the poison pattern. A configuration with more than 31 fold bits takes
fold columns 31 and up from the nonzero even-weight elements of ``S`` in increasing order (up to
62 fold bits; the elaboration check refuses more). Both shipped configurations use only odd-weight
fold columns:

::

   fold bits  0.. 7:  C1 C2 C4 C7 C8 CB CD CE
   fold bits  8..15:  D0 D3 D5 D6 D9 DA DC DF
   fold bits 16..23:  E0 E3 E5 E6 E9 EA EC EF
   fold bits 24..30:  F1 F2 F4 F7 F8 FB FD

The fold contribution of the address is the same for all beats of a granule; ``elb_ecc`` computes
it once per granule and XORs in the constant contribution of each beat index.

Poison pattern
~~~~~~~~~~~~~~

``P = FE`` (weight 7, in ``S``, not a fold column in either shipped configuration). A poisoned slot
(``elb_wrd_t.poison``) or a slot read with a parity error (``elb_wrd_t.perr``) is written with
``P`` XORed into the check bits of every beat.

Decoding
--------

Per beat, from the syndrome ``s``:

=======================================  ==========================  ==============================
syndrome                                 class                       data out
=======================================  ==========================  ==============================
``s == 0``                               clean                       as read
``s == H_d[j]`` for a data bit ``j``     CE (data bit ``j``)         bit ``j`` inverted
``s == 1 << i`` (check bit ``i``)        CE (check bit ``i``)        as read
any other nonzero ``s``                  UE                          as read (uncorrected)
=======================================  ==========================  ==============================

Per granule: ``ue`` = some beat is UE; ``ce`` = some beat is CE and no beat is UE (``ce`` and
``ue`` are never both set). The data of a UE granule is delivered uncorrected in the beats that are
UE and corrected in the others; the return buffer turns ``ue`` into ``err`` (SLVERR at the port).

What is guaranteed
------------------

For the shipped configurations (at most 31 fold bits, all of odd weight), with ``Δ`` the XOR of the
fold vector used at write and at read (an address difference, a beat-position difference, or both):

1. No data or check error, ``Δ`` = 0: clean. Any single data or check bit error: corrected, CE.
   Any double data/check bit error: UE (standard SECDED).
2. ``Δ`` of odd weight (one, three, five, ... differing address or beat bits), no data error:
   the syndrome is an odd-weight element of ``S``, never zero and never a data or check column:
   always UE.
3. ``Δ`` of weight two: the syndrome is a nonzero even-weight element of ``S``: always UE.
4. ``Δ`` of even weight four or more: the syndrome is an even-weight element of ``S``; it is UE
   unless it is zero, in which case the read is accepted as clean (aliasing, below).
5. No address difference alone ever decodes as CE: there is no miscorrection from a wrong address.
6. A single-bit ``Δ`` together with one data or check bit error: the syndrome has even weight and
   is nonzero: always UE. With a ``Δ`` of two or more bits, a data error can turn the syndrome into
   a data column (miscorrection); this is not excluded.
7. The syndrome of a single-bit ``Δ`` is the fold column of that bit: the logged syndrome tells
   which address or beat bit differed (an odd-weight syndrome with ``v[7] = v[6] = 1`` other than
   ``FE`` is either that, or an error of three or more data bits).

A configuration with more than 31 fold bits keeps guarantees 1, 3 (weight two), 5 and the
single-bit part of 2, but a ``Δ`` of weight three can alias there.

Aliasing of multi-bit address differences
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only a ``Δ`` of even weight four or more can alias, exactly when ``H_f * Δ = 0``. The fold columns
span all of ``S`` (rank 6), so of all ``2^31`` (``2^30``) differences ``2^25`` (``2^24``) alias,
1/64 of all differences and 1/32 of the even-weight ones. Counted by weight (``vision_main``;
``dashcam_lite`` in brackets):

==================  =======================  =========================
weight of ``Δ``     differences              aliasing (syndrome zero)
==================  =======================  =========================
1, 2, 3, 5          all                      none
4                   31,465 (27,405)          1,085 (945), 3.4 %
6                   736,281 (593,775)        22,568 (18,200), 3.1 %
==================  =======================  =========================

Within one field (differences confined to it): the beat index (3 bits), BA, BG and rank never
alias; the granule column (7 bits, rank 5) has 3 aliasing patterns out of 127; the row (16 bits,
rank 6) has 1,023 out of 65,535. A difference spread over several fields aliases with the same
1/32 rate for even weight.

Poison guarantees
~~~~~~~~~~~~~~~~~

Read back at the address it was written to, every beat of a poisoned granule has syndrome ``P``,
which is UE for every address (``P`` is nonzero, in ``S`` and not a data or check column). It also
stays UE with one data or check bit error in the beat (the syndrome then has even weight and is
nonzero) and when read at an address differing in one or two fold bits (``P XOR`` one or two fold
columns is a nonzero element of ``S``). A poisoned beat with two further bit errors can decode as
CE; the granule is still UE while any other beat is. The log shows syndrome ``FE`` for poison.

Write path (encode)
-------------------

``enc_valid_i`` / ``enc_i`` (``elb_wrd_t``: ``perr``, ``poison``, ``addr``, ``strb``, ``data``)
arrive from the write data SRAM ``ELB_WRD_LAT`` cycles after the DFI write path's request;
``enc_valid_o`` / ``enc_o`` (``elb_wrd_coded_t``) follow exactly ``ELB_ENC_LAT`` = 1 cycle later
(registered). No backpressure.

* Check bits: as above, with ``poison = enc_i.poison | enc_i.perr``. The encoder always computes
  check bits; ``csr.init.ecc_en`` does not affect the write path, so data written while ECC is off
  reads back correctly once it is switched on.
* Masks: ``mask[b*L + l]`` (``L = (W+8)/8`` byte lanes per beat, data lanes ``l`` < ``W/8``) is
  ``!strb[b*W/8 + l]`` for the data lanes. The check lane ``l = W/8`` of beat ``b`` is masked only
  when every data strobe of that beat is 0: then nothing of the beat is written and the DRAM keeps
  the beat's old data and check bits, which stay consistent. Otherwise the check lane is written.

Partial writes (not every strobe set)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write whose strobes are not all set never reaches the encoder as such: the transaction scheduler
turns it into a locked read-modify-write (``doc/units/txn.rst``, "Read-modify-write"), whose merge
(below) leaves every strobe of the slot set before the write's column command is granted. The
encoder's per-lane masking is kept for the mask rule above; with read-modify-write every granule
it encodes has all strobes set, so every beat it writes is consistent (assertion ``a_enc_full``).

Read path (decode)
------------------

``dec_valid_i`` / ``dec_i`` (``elb_rd_raw_t``: ``src``, ``port``, ``buf_idx``, ``addr``, 8 coded
beats) from the DFI read path, one burst per cycle at most, no backpressure. ``dec_valid_o`` /
``dec_o`` (``elb_rd_fill_t``: ``src``, ``port``, ``buf_idx``, ``ce``, ``ue``, ``data``) follow
exactly ``ELB_DEC_LAT`` = 2 cycles later (two register stages, below); the granule's fault
pulse and log record (``flt_ce_o``, ``flt_ue_o``, ``ecc_log_o``) come when its read's delivery is
final (section "Reporting once"). ``src`` (``elb_pkg::elb_src_e``) is the read's source: ``ELB_SRC_PORT`` (a port
read: the return buffer takes the granule), ``ELB_SRC_RMW`` (a read-modify-write read:
``buf_idx`` is its write's slot; the merge pipeline takes it), ``ELB_SRC_SCRUB`` (a patrol scrub
read: only the scrub result and the write-back capture take it). Internal reads never enter a
port's return buffer. Every decoded granule whose delivery is final, whatever its source, raises
the fault pulses and the log record by the rules below.

* ``csr.init.ecc_en`` = 1: decoding as above.
* ``csr.init.ecc_en`` = 0: the data bits pass uncorrected, ``ce`` = ``ue`` = 0, no fault pulse and
  no log record.

``csr.init.ecc_en`` is sampled with the burst into stage 1 and travels with it, so a burst is
decoded by the enable of the cycle it entered the decoder.

Decode stages
~~~~~~~~~~~~~

==========  ==================================================================================
stage       register contents (all with enables, only the valid bits reset)
==========  ==================================================================================
1           per beat the syndrome ``s[b] = H_d * d'[b] XOR c'[b] XOR fold(addr, b)`` (8 x 8 bits)
            and the received data bits; ``src``, ``port``, ``buf_idx``, ``addr``; the sampled
            ``ecc_en``; valid (reset), self-test valid (reset)
2           the corrected granule with ``ce``, ``ue`` (``dec_o``), ``dec_valid_o``, the
            granule's fault bits and log record (reset); the self-test's class and corrected
            data
==========  ==================================================================================

Stage 2 decides from the registered syndromes alone: the compare with the 64 data columns and the
8 check columns, the correcting XOR, the granule OR of the beat classes, the poison and fold-space
tests of the error class and the first-beat select of the log. The address of a burst is
registered with stage 1 and is the address of the log record; the write-back capture takes the
address that stage 2 passes on with the fill (section "Write-back of corrected data").

Fault pulses and log record
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a granule with ``ce`` (``ue``), ``flt_ce_o`` (``flt_ue_o``) pulses for one cycle, and
``ecc_log_o`` (``elb_pkg::elb_ecc_log_t``) is valid for that cycle only, in the cycle in which the
granule's result is reported (section "Reporting once"):

===============  =========================================================================
field            value
===============  =========================================================================
``valid``        1 in the pulse cycle, else 0
``ue``           the granule is UE (else it is CE)
``addr``         ``dec_i.addr`` packed ``{rank, bg, ba, row, col}``, right-aligned, zero-extended
``beat``         bit ``b`` set when beat ``b`` has a nonzero syndrome (CE or UE)
``syndrome``     the syndrome of the lowest-numbered beat with a nonzero syndrome
``cls``          error class ``elb_pkg::elb_ecc_cls_e`` from the syndromes of all 8 beats (below)
===============  =========================================================================

Error class (``cls``), decided in the decode stage from the eight beat syndromes ``s[b]``:

===================  ==========================================================================
class                condition
===================  ==========================================================================
``ECC_CLS_CE``       the granule is CE
``ECC_CLS_POISON``   the granule is UE and every beat has ``s[b] == P`` (``FE``): the granule was
                     written poisoned (or from a slot with a parity error) and read back at its
                     own address without further error
``ECC_CLS_ADDR``     the granule is UE, not poison, and every beat has a nonzero ``s[b]`` inside
                     the fold space ``S``: the pattern of a read of the wrong row, column, bank
                     or rank (the same fold-column sum in every beat) or of beats in the wrong
                     positions (beat-index differences, inside ``S`` too)
``ECC_CLS_UE``       any other UE granule (double or multiple data or check bit errors, mixed
                     patterns)
===================  ==========================================================================

How far the classes can be told apart (the guarantees above): a pure address difference of odd
weight or of weight two always gives ``ADDR``; one of even weight four or more gives ``ADDR``
unless it aliases (then the read is clean and nothing is logged). An address difference together
with a data error in some beat gives a syndrome outside ``S`` in that beat and is logged as
``UE``. Random data (for instance a burst of a command the device ignored) has each beat syndrome
in ``S \ {0}`` with probability 63/256, so it is classed ``ADDR`` with probability below
``1.4e-5``; a double-bit error in one beat leaves the other beats clean and is never ``ADDR``.
A poisoned granule read at a wrong address has ``P`` XOR a fold contribution in each beat, which
lies in ``S``: it is classed ``ADDR``, not ``POISON``.

Outside the pulse cycle all fields of ``ecc_log_o`` are 0. The error log (``elb_ecc_log``, below)
keeps the records and counts.

Reporting once (``elb_ecc_rel``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A read still in the safety monitor's replay buffer at a CA parity alert is issued again by the
replay, and its granule is decoded twice; the return buffer keeps the second delivery
(``doc/units/safety.rst``, "Read data inside the window"). A read's result (fault pulse, log
record, scrub result) is therefore reported once, for its final delivery, and its write-back is
captured once: the result of
every decoded DFI read waits in a FIFO of ``CFG.replay_depth + 4`` entries, in fill order, and is
reported when its read leaves the replay buffer by age (``ecc_rd_leave_o`` of ``elb_safety``,
registered there, one per read, in issue order, which is fill order), one result per cycle: the
FIFO takes ``ecc_rd_leave_o`` into its release count register and reports from its output
registers one cycle later, so a result is reported 3 cycles after its read leaves the buffer at
the earliest; the fault pulses, ``ecc_log_o`` and the scrub result (``rep_valid_o`` / ``rep_o``
to the transaction scheduler's scrub port) are registered. The sequence's events:

* the start of each replay (``rp_drive`` rises: the DFI interface is idle, every read of the buffer
  is issued again) drops every result not yet released, also those of the granules still in the
  two decode stages;
* the resume (the sequence ends without a stop) releases every result waiting, also those of the
  granules decoded in the next two cycles;
* an uncorrectable stop (``safety_stop``) or an init start drops every result not yet released:
  the reads are answered as lost or forgotten.

The write-back capture (section "Write-back of corrected data") takes only a fill that the FIFO
keeps (not one dropped in its own cycle or in the decode stages at a replay start) and marks that
fill's FIFO entry until the entry is released; an uncorrectable stop or an init start clears the
marks. A replay delivers each read of the buffer again into the FIFO entry of its first delivery
(the unreleased entries are the delivered reads of the buffer, the oldest first, and the replay
issues the buffer in order), so a second delivery that finds its entry marked is not captured: the
first delivery's write-back covers the granule, or a newer write that dropped it does. A
write-back does not wait for its read's release: the queue turns over in a few cycles whatever the
alert window. With CA parity off a read leaves the buffer in the cycle of its fill, so its result
is reported 3 cycles after the fill, 6 after the burst's last ``dfi_rddata_valid`` word; with CA
parity on at ``max(fill, c + W) + 3``, ``c`` the read's issue cycle and ``W`` the alert window;
both when nothing older waits in the replay buffer and no alert is handled (safety monitor
specification, "Fault reporting", ``ECC_CE``). A full FIFO reports its oldest result at once: only
a replay list longer than the replay buffer (reads held in the write-CRC retention FIFO as well)
can fill it. A port read held by the write-CRC retry is released when it leaves the replay buffer,
not when it leaves the retention FIFO, so a retry that issues it again reports its result a second
time (fault pulse, log record, ``ECC_CNT``).

Read-modify-write merge (``elb_ecc_rmw``)
-----------------------------------------

A partial write ``W`` (slot ``S``) issues an internal read of its own granule (source
``ELB_SRC_RMW``, ``buf_idx`` = ``S``, ``doc/units/txn.rst``). Its decoded line is merged into ``S``
here; the write then issues as a full write and the normal encoder re-encodes the merged line with
the address folded in (``enc_i.addr`` is the write's address, which is the read's).

Ports
~~~~~

==========================  ===  ==================================================================
port                        dir  meaning
==========================  ===  ==================================================================
``arm_valid_i``             in   one-cycle pulse: an RMW read for slot ``arm_slot_i`` entered the
``arm_slot_i``                   read pool (transaction scheduler)
``lost_valid_i``            in   one-cycle pulse: the RMW read of slot ``lost_slot_i`` left the
``lost_slot_i``                  replay buffer with its data lost (safety monitor, registered)
``retry_valid_o``           out  one-cycle pulse (registered): that read's slot was still armed; its
``retry_slot_o``                 write requests the read again (transaction scheduler)
``fill_valid_i``            in   decoded granule of the ECC decoder (``dec_valid_o`` / ``dec_o``)
``fill_i``                       with ``src``, ``buf_idx``, ``ue``, ``data``
``mrd_valid_o``             out  slot read request to the data buffers' merge port (valid/ready)
``mrd_slot_o``              out  the slot to read
``mrd_ready_i``             in   the merge port reads the slot in this cycle
``mrd_data_valid_i``        in   one cycle after the read: the slot's word (``poison``, ``strb``,
``mrd_word_i``, ``mrd_perr_i``   ``data``) and its parity error, from the RAM output
``mwr_valid_o``             out  merged word for slot ``mwr_slot_o`` (registered); the data
``mwr_slot_o``, ``mwr_o``        buffers write it into the SRAM (never refused)
``done_valid_o``            out  one-cycle pulse, one cycle after ``mwr_valid_o``: the merged word
``done_slot_o``, ``done_ue_o``   of the slot is in the SRAM; ``ue``: the read was uncorrectable
                                 or the slot word had a parity error (the slot is poisoned)
==========================  ===  ==================================================================

Arming
~~~~~~

A per-slot bit ``armed[S]`` is set by ``arm_valid_i`` and cleared when a fill for ``S`` is taken.
Only a fill with ``src`` = ``ELB_SRC_RMW`` and ``armed[buf_idx]`` set is taken into the FIFO; any
other RMW fill is dropped (a second delivery of the same read after a CA parity replay, or a fill
for a slot that has since been freed and given to another write). So the merge of a slot happens
once per RMW read, and never into a slot that no longer belongs to its write.

A lost read (``lost_valid_i`` in cycle ``t``, slot ``S``: released with ``err`` on the
uncorrectable path, ``doc/units/safety.rst``, "Replay buffer") whose slot is still armed, and
whose fill is not taken in ``t``, will never deliver: ``armed[S]`` is cleared and
``retry_valid_o`` names ``S`` in ``t + 1``, so that its write requests the read again
(``doc/units/txn.rst``, "Read-modify-write"). A slot no longer armed has its fill taken (the
merge is in the FIFO or done) and is left alone. No fill of the lost read can come afterwards and
merge into the slot armed for the next read: the safety monitor releases reads as lost only with
the DFI interface idle, and its loss pulse is registered, so it comes no earlier than the
decoder's last fill of that read.

Pipeline
~~~~~~~~

1. **FIFO** (``ELB_RMW_MAX`` = 4 entries of slot, ``ue`` and the decoded line): a taken fill in
   cycle ``t`` is in the FIFO from ``t + 1``. The transaction scheduler keeps at most
   ``ELB_RMW_MAX`` RMW reads in the read pool or in flight whose merge has not completed, so the
   FIFO never overflows (assertion).
2. **Slot read**: while the FIFO is not empty and no merge is in the read stage,
   ``mrd_valid_o`` is high with the head's slot. The merge port takes it (``mrd_ready_i``) in a
   cycle in which the DFI write path does not read the SRAM (the write path has priority; the
   merge has priority over forwarding). Read in cycle ``r``.
3. **Merge** (cycle ``r + 1``, from the RAM output): per byte ``k`` of the granule,
   ``data[k] = strb[k] ? slot.data[k] : line.data[k]``; ``strb`` = all ones; ``poison =
   slot.poison | mrd_perr_i | line.ue``. The result is registered: ``mwr_valid_o`` in ``r + 2``;
   the FIFO head is popped in ``r + 1``.
4. **Write**: the data buffers write ``mwr_o`` into the SRAM in ``r + 3`` (their write register
   takes the merged word before any port granule). ``done_valid_o`` pulses in ``r + 3``; the
   transaction scheduler makes the write eligible from ``r + 4``, and the DFI write path's read of
   the slot comes after the write's column grant, so it reads the merged word.

Rate: one merge every two cycles at most. Latency from the fill to ``done_valid_o``: 4 cycles with
an idle read port (``t`` fill, ``t + 1`` read, ``t + 2`` merge, ``t + 3`` merged word,
``t + 4`` RAM write and done).

Per byte
~~~~~~~~

========================  ==============================================================
slot strobe of byte k     merged byte k
========================  ==============================================================
1                         the new byte of the write (``slot.data``)
0                         the byte read from DRAM, corrected when the read was CE
                          (uncorrected in a UE beat)
========================  ==============================================================

Poison
~~~~~~

When the RMW read is UE (a double error, an address-fold mismatch, or a granule written poisoned),
or the slot word read for the merge has a parity error, the merged word has ``poison`` = 1: the
encoder writes every beat with the poison pattern ``P`` (section "Poison pattern"), never with
clean check bits, and every later read of the granule is UE and answers SLVERR. The decoder's
``flt_ue_o`` pulse and log record of the RMW read report it (fault class ``ECC_UE``). The write's
B response was posted when it entered the write pool (architecture, "Ordering and consistency"),
so it cannot carry SLVERR; the uncorrectable fault and the error log record are the report.

Write-back of corrected data (``elb_ecc_wb``)
---------------------------------------------

A port or scrub read (``src`` ``ELB_SRC_PORT`` or ``ELB_SRC_SCRUB``) whose granule is CE schedules
a write-back of the corrected line when ``RMW_CTRL.WB_EN`` is set and ``RMW_CTRL.WB_QUOTA`` is
not 0. An RMW read needs none: its write rewrites the whole granule. Never for an uncorrectable
read.

Queue
~~~~~

The capture keeps up to ``ELB_WB_DEPTH`` = 4 write-backs (``elb_pkg``) in a queue in capture order.
Each entry holds the corrected line, its address (the fill's address from decode stage 2), the
port of the read (0 for a scrub read) and, once granted, its write slot, and is in one of the
states

==========  ===================================================================================
state       meaning and transition
==========  ===================================================================================
*held*      captured, no slot yet. The oldest held entry requests a write slot from the data
            buffers' internal write requester (quota ``RMW_CTRL.WB_QUOTA``); the grant moves it
            to *slotted*.
*slotted*   the entry holds its slot; the oldest slotted entry writes its line into the slot
            with all strobes set (valid/ready to the data buffers); the transfer moves it to
            *written*.
*written*   the oldest entry of the queue, once written, is offered to the write pool
            (``doc/units/txn.rst``, "Write-back requester"); the transfer frees the entry.
*dropped*   a write column command named its address while it was *held*: it leaves in order,
            one entry per cycle at each stage, without a slot, a data write or an offer.
==========  ===================================================================================

The three stages work in queue order, each on its own oldest entry, so several entries hold slots
at once: up to ``min(ELB_WB_DEPTH, WB_QUOTA)`` (the quota counts every slot the requester holds,
also those of write-backs already in the write pool; ``WB_QUOTA`` resets to 4, the queue depth).
One write-back enters the write pool per cycle at most.

Capture and drops
~~~~~~~~~~~~~~~~~

* **Capture**: a CE fill of a port or scrub read is captured into a free entry when write-back is
  on, the in-flight check below finds no newer write, and no *live* entry (held, slotted or
  written, not stale) has its address. A fill whose address a live entry already has is not
  captured and not counted: that entry writes back the same corrected line (a write of the granule
  between the two reads would have dropped it or made it stale, so it would not be live). A replay's
  second delivery of a read whose first delivery was captured is not captured and not counted
  either (section "Reporting once"), nor is a fill that the result FIFO does not keep.
* **Queue full**: a CE fill that would be captured while all ``ELB_WB_DEPTH`` entries are in use
  (dropped entries included until they leave) is not written back; this is the only drop for want
  of room.
* **In-flight check** (a newer write before the capture): a write of the granule issued between
  the read's column command and the capture may have overwritten it, so the corrected line would
  be stale. The capture keeps a mirror of the DFI read path's in-flight FIFO (32 entries: the
  address of every read issued to the DFI, in issue order, popped with each completed burst,
  discarded or not, and emptied by its flush); a write column command marks every mirror entry of
  its address dirty. A read whose entry is dirty when it completes, or whose address a write
  column command names in the ``1 + ELB_DEC_LAT`` = 3 cycles to its fill (the DFI read path's
  output register and the two decode stages), is not written back (dropped).
* **Newer write after the capture**, for every entry of the queue: each entry compares its
  address with every write column command. A *held* entry it names is *dropped*; a *slotted* or
  *written* entry it names is marked stale (also in the cycle of the offer's transfer), and the
  transaction scheduler retires a stale write-back in its insertion stage and frees its slot. A
  write to the granule whose column command is granted in the cycle of the transfer (it issues
  one cycle later) makes it stale too; one that is in the write pool in the write-back's
  insertion stage, queued or granted in that cycle, drops it there (compare of the insertion
  stage). Writes inserted after the write-back wait for it (WAW), so a write-back never
  overwrites a newer write.

``WB_DROP_CNT`` counts every write-back not written for these reasons: a CE fill refused for a
full queue or by the in-flight check, an entry *dropped* while held, and the write-backs the
transaction scheduler retires (stale or WAW). The queue reports its own drops on ``lost_o``, one pulse
per cycle, never in the cycle after an offer's transfer (the cycle in which the transaction
scheduler may retire that write-back, which the same counter counts); drops that meet in one cycle
(a refused fill and a dropped entry) or wait for such a cycle are kept in a pending count (at most
``ELB_WB_DEPTH + 2``), so each drop is counted once and ``WB_DROP_CNT`` may lag its cause by a few
cycles. ``RMW_STATUS.WB_PEND`` is 1 while some entry is
in use.

Timing: a capture in the cycle of its fill (the entry is used from the next cycle); slot request
from the next cycle; the stages are registered states per entry and three in-order pointers, the
data and offer multiplexers select one of 4 entries by pointer; each entry's address compare
(28 bits) with the issued write and with the fill is one compare per entry.

Pipeline, rates and timing
--------------------------

====================================  =======================================================
path                                  depth and rate
====================================  =======================================================
``enc_valid_i`` -> ``enc_valid_o``    1 cycle (``ELB_ENC_LAT``), 1 burst per cycle
``dec_valid_i`` -> ``dec_valid_o``    2 cycles (``ELB_DEC_LAT``), 1 burst (8 beats) per cycle
RMW fill -> ``done_valid_o``          4 cycles with a free read port, 1 merge per 2 cycles
====================================  =======================================================

The two decode stages are the "two-stage ECC decode" part of the stage "read-data align and
two-stage ECC decode" of the isolated-read budget (3 cycles with the DFI read-data aligner's
output register). The decoder adds ``ELB_DEC_LAT`` = 2 cycles to every read, nothing else.

Critical paths (decode), each ending in a register:

* stage 1: the bypass of the boot self-test's input (a 2:1 select), then per check bit the XOR
  tree of the largest row (30 data bits and the received check bit: 31 inputs, 5 XOR levels) in
  parallel with the 28-input address fold tree (5 levels), and one XOR with the constant beat
  fold: about 7 gate levels into the syndrome register;
* stage 2: the 8-bit compares of the registered syndrome against the 64 data columns and 8 check
  columns (3 levels), the correcting XOR and the ECC-enable select into the data register; in
  parallel the beat class (an OR of 72 compares, 3 levels), the granule OR over 8 beats, the
  poison and fold-space tests and the first-beat select of the log syndrome (3 to 4 levels): about
  8 to 10 gate levels into the output registers.

The return buffers' RAM write (``doc/units/dbuf.rst``) starts at the stage 2 register, so no
decode logic is in the path into the RAM macros. Measured by a unit synthesis of ``elb_ecc`` at
``vision_main`` (``syn/unit_synth.sh``, slow-corner RVT cells, no wires, ideal clock, inputs at the
clock edge) and OpenSTA at 2,500 ps: stage 1 759 ps from ``dec_i`` to the syndrome register,
stage 2 794 ps from the stage 1 registers; ``elb_ecc`` 49,668 cells (``elb_ecc_dpipe`` 7,075 with
1,734 flops, ``elb_ecc_wb`` with its four-entry queue 16,384 with 3,196 flops); the worst path of
the unit, 1,643 ps, is the encode path from the self-test's state through the encoder input
select, unbuffered there (a high-fanout net the flow buffers). The encoder is one XOR tree of 32 inputs per
check bit.

Parameters and elaboration checks
---------------------------------

``elb_ecc``: ``CFG`` (``elb_pkg::elb_cfg_t``) and the struct types ``wrd_t``, ``wrd_coded_t``,
``rd_raw_t``, ``rd_fill_t``, ``col_issue_t``, ``wd_t``, ``dram_addr_t`` as the top passes them. Checked at elaboration: ``dq_check_w`` = 8,
``dq_data_w`` of 32 or 64, the struct widths against the configuration, at most 62 fold bits, and
the code itself (``elb_ecc_pkg::code_ok``: data columns distinct, of odd weight three or more,
outside ``S``; fold columns distinct, nonzero, inside ``S``; ``P`` inside ``S``, of odd weight and
not a fold column). ``elb_ecc_enc``, ``elb_ecc_cor`` and ``elb_ecc_dec``: ``DATA_W`` of 32 or 64.
``elb_ecc_dpipe`` and ``elb_ecc``: ``ELB_DEC_LAT`` = 2 (the stages are built for it).

Reset
-----

``rst_n`` clears ``enc_valid_o``, the stage 1 valid bits, ``dec_valid_o``, the fault pulses and
``ecc_log_o`` (all fields), the result FIFO's pointers, counts and event registers,
the merge pipeline's arming bits, FIFO, stage valids and done pulse, and the write-back queue's
entry states, stale marks, pointers, entry count and pending lost count, and the in-flight
mirror (valid and dirty bits, pointers). The data registers
(lines, addresses, slots) have enables and no reset.

Assertions
----------

``elb_ecc_enc``, ``elb_ecc_cor`` and ``elb_ecc_dec`` are combinational and have no clock; the
decode properties are asserted at the end of ``elb_ecc_dpipe``: per beat, CE and UE never both
set, a correction inverts at most one data bit, and data changes only with a CE; per granule,
``ce`` and ``ue`` never both set; ``flt_ce_o`` / ``flt_ue_o`` only with ``dec_valid_o``, never
together and equal to the granule's ``ce`` / ``ue``; ``ecc_log_o.valid`` exactly with a fault
pulse; no fault pulse for a granule read while ``ecc_en`` was 0; ``dec_valid_o`` exactly two
cycles after ``dec_valid_i``; never a read and a self-test burst together. At the end of
``elb_ecc``: ``enc_valid_o`` exactly one cycle after ``enc_valid_i``; every granule the encoder
takes has all strobes set unless its slot read had a parity error (``a_enc_full``); no traffic
during the self-test. ``elb_ecc_rmw``: no FIFO overflow, merge-read data exactly one cycle after
each read, a merge only with a FIFO head, the read request held until ready, no slot armed twice,
no loss of a read in its slot's arming cycle, no RMW fill for a slot retried after a loss before
the slot is armed again.
``elb_ecc_rel``: released results never exceed the results waiting, the FIFO count within its
depth and equal to its pointers' distance, a read leaving the replay buffer outside a sequence
always finds its result waiting, a log record only with its fault pulse. ``elb_ecc_wb``: a capture only of a
fill the result FIFO keeps and not of a read already captured, a
completed burst always has a mirror entry, the mirror never overflows, every
fill follows its decoder input by two cycles, the slot write held until ready, a slot grant only
with a request.

Scrubber connection
-------------------

The patrol scrubber (``elb_ecc_scrub``) connects to the scrub port of the transaction scheduler
(``doc/units/txn.rst``, "Scrub port"); the error log takes ``ecc_log_o``.

Error injection and boot self-test
----------------------------------

* Write-data injection: with ``inj_arm_i`` (from the safety monitor) the next coded burst, or with
  ``csr.safety.inj_addr_match`` the next whose granule address (packed as the log address) equals
  ``csr.safety.inj_addr``, has data bits 31..0 of beat ``csr.safety.inj_beat`` inverted where
  ``csr.safety.inj_data_mask`` is 1 and its check bits where ``csr.safety.inj_check_mask`` is 1, at
  the encoder output; ``inj_done_o`` pulses in the cycle the burst is on ``enc_o``.
* Boot self-test (``elb_ecc_bist``, started by the init sequencer with ``bist_start_i``): while it
  runs it replaces both inputs of the datapath, so the real encoders and decoders are tested; its
  bursts raise no ``enc_valid_o``, ``dec_valid_o``, fault pulse or log record, and it needs the
  normal inputs idle (assertion ``a_bist_alone``; true during initialization). 16 steps of
  ``2 + ELB_DEC_LAT`` = 4 cycles (the pattern into the encoder; the registered coded burst, with
  the step's error bits inverted, into decode stage 1; stage 2; the compare of the stage 2
  result), 64 cycles in all: four patterns (zeros, ones, 0xAA.., 0x55..) at step-dependent
  addresses, each clean, with one data bit, one check bit and two data bits of one beat inverted
  between encoder and decoder; the decoder's class is taken before ``csr.init.ecc_en``. Step
  ``s`` (0 to 15) drives pattern ``s[3:2]`` and error kind ``s[1:0]`` in beat ``b = s mod 8``, with
  ``d = (5 s + 3) mod DATA_W``: kind 1 inverts data bit ``d`` of beat ``b``, kind 2 check bit
  ``2 + s[3:2]`` (bit ``DATA_W + 2 + s[3:2]`` of the coded beat), kind 3 data bits ``d`` and
  ``(d + 1) mod DATA_W``; kind 0 inverts nothing (``BIST_CTRL.INJECT`` adds bit 0 of beat 0 to
  every step; ``DATA_W``, 64 or 32, is a power of two). So the single data errors are steps 1, 5,
  9, 13 (beats 1, 5, 1, 5; data bits 8, 28, 48, 68 mod ``DATA_W``), the check-bit errors steps 2,
  6, 10, 14 (beats 2, 6, 2, 6; check bits 2 to 5) and the double errors steps 3, 7, 11, 15 (beats
  3, 7, 3, 7; data bits 18, 38, 58, 78 mod ``DATA_W`` and the next ones); a safety analysis takes
  the self-test's coverage of the ECC logic from these positions. ``bist_done_o``, ``bist_fail_o``,
  ``bist_step_o`` (first failing step) and ``flt_bist_o`` (one pulse at the first mismatch).

Patrol scrubber (``elb_ecc_scrub``)
-----------------------------------

The scrubber reads every granule of a programmed range, one after the other, at a programmed
rate, so that a single-bit error found in a granule no port reads is corrected (by the write-back
of the corrected line) before a second error in the same beat makes it uncorrectable, and so that
uncorrectable granules are found and logged early. Its reads go through the normal decode path:
their errors raise ``ECC_CE`` / ``ECC_UE``, enter the error log and are counted there like any
other read's; the scrubber keeps its own counts in addition.

Ports
~~~~~

=========================  ====  =======================================================================
port                       dir   function
=========================  ====  =======================================================================
``clk``, ``rst_n``         in    core clock, reset
``csr_i``                  in    ``csr.scrub`` (interval, range, clear pulse), ``csr.init.ecc_en``,
                                 ``csr.init.rank_en``
``cnt_clr_i``              in    ``CNT_CTRL.CLEAR`` pulse: zeroes the counts, like ``SCRUB_CTRL.CLEAR``
``hold_i``                 in    level: no new scrub read is offered (top: init not done or running, a
                                 quiesce under way or accepted, a timing apply pending, safety stop)
``flush_i``                in    pulse (top: the init start): restart the walk at ``SCRUB_START``
                                 (after an offer not yet taken, which stays); reads in flight stay
``scrub_rd_valid_o``       out   a scrub read of one granule is offered (registered)
``scrub_rd_ready_i``       in    the read pool takes it (the read is issued in this cycle)
``scrub_rd_addr_o``        out   ``elb_dram_addr_t``: the granule (registered, stable while offered)
``scrub_done_valid_i``     in    the decode result of the oldest scrub read in flight (issue order)
``scrub_done_ce_i``        in    ... it was corrected (CE)
``scrub_done_ue_i``        in    ... it was uncorrectable (UE, address mismatch or poison)
``lost_i``                 in    pulse (safety monitor, registered): a scrub read left the replay
                                 buffer with its data lost (uncorrectable stop); no result comes
``pass_o``                 out   pulse: a pass completed (to the error log's interrupt status)
``sts_o``                  out   ``elb_scrub_walk_t``: state, current address, in-flight count, counts
=========================  ====  =======================================================================

``scrub_rd_valid_o`` / ``scrub_rd_ready_i`` is a valid/ready handshake: once offered, the read stays
offered with a stable address until it is taken, whatever ``hold_i`` or the interval do meanwhile.
``ready`` may depend on ``valid``. The read path behind the port (read pool entry at the lowest
priority, the read, its decode) is the scrub port of the transaction scheduler
(``doc/units/txn.rst``, "Scrub port"), to which the top level connects the scrubber; it
returns exactly one ``scrub_done_valid_i`` per taken read, with at most one of ``ce`` and ``ue``
set, and never in the cycle of the read's own transfer. Results come in DRAM issue order, which is
the order the reads were taken unless the transaction scheduler issues the two reads in flight the
other way round (they are consecutive granules, so this takes two banks, or a row that port
traffic opened for the second one). The counts do not depend on the order; the completion of a
pass is marked by the in-flight FIFO at the first or second result of the pair, so
``SCRUB_PASSES`` and ``pass_o`` may come one result early or late, never lost or doubled.
A corrected scrub read is written back by the write-back requester of that plumbing; the scrubber
does not write.

Address walk
~~~~~~~~~~~~

Addresses are packed DRAM granule addresses ``{rank, bg, ba, row, col}`` (``col`` the granule
column), right-aligned, as in the error log and ``INJ_ADDR``; ``A`` bits wide (28 in
``vision_main``, 27 in ``dashcam_lite``). The walk goes in increasing packed order, so the granule
column runs fastest: 128 consecutive reads hit one open row, then the next row of the same bank
follows, then the next bank.

* The current address ``cur`` is the granule of the next read (offered or to be offered).
* While the scrubber is off (``SCRUB_INTERVAL`` = 0 or ``csr.init.ecc_en`` = 0, and no read
  offered), and at ``flush_i`` (with a read offered: once it is taken), ``cur`` = ``SCRUB_START``.
  Turning the scrubber on starts a pass at ``SCRUB_START``.
* When a read is taken, ``cur`` becomes ``SCRUB_START`` if ``cur >= SCRUB_END`` (unsigned compare of
  the ``A``-bit values) or if ``cur + 1`` lies in a rank that is not enabled
  (``csr.init.rank_en``), else ``cur + 1``. The read taken with ``cur >= SCRUB_END`` or with the
  wrap of the rank rule is the last of its pass.
* ``SCRUB_START`` and ``SCRUB_END`` may be written while the scrubber runs: ``SCRUB_END`` acts from
  the next taken read, ``SCRUB_START`` from the next wrap. Software keeps ``SCRUB_START <=
  SCRUB_END``, both in enabled ranks and below the capacity (``MAP_CAPACITY``); a ``SCRUB_START``
  above ``SCRUB_END`` gives passes of one granule; a ``SCRUB_START`` in a rank that is not enabled
  offers no read (the scrubber waits, ``SCRUB_STATUS.ACTIVE`` stays 1). The whole capacity of
  ``vision_main`` is ``SCRUB_START`` = 0, ``SCRUB_END`` = ``2^28 - 1``; of ``dashcam_lite`` (one
  rank) 0 and ``2^26 - 1``.

Rate and reads in flight
~~~~~~~~~~~~~~~~~~~~~~~~

``SCRUB_INTERVAL`` = ``N`` (core cycles, 24 bits): a read is offered at the earliest ``N`` cycles
after the cycle in which the previous one was taken, so at most one granule per ``N`` cycles (with
``N`` = 1 one per cycle). Time spent waiting for ``ready`` is not made up later: the next read
counts its ``N`` cycles from the previous read's transfer. At most ``MAX_INFLIGHT`` = 2 scrub reads
are in flight (taken, result not yet back); a read is offered only while fewer than 2 are in
flight, so the scrubber never holds more than two read-pool entries. A full pass of ``G`` granules
takes at least ``G * N`` cycles; for the whole ``vision_main`` capacity (``2^28`` granules) in
24 hours at 400 MHz, ``N`` = 128,000 (one read per 320 us, under 0.001 % of the read slots).

A new read is offered only while ``hold_i`` is low, the scrubber is on, fewer than two reads are in
flight and the rank of ``cur`` is enabled. An offered read enters the read pool at the lowest
priority: it takes only an insertion cycle in which no port read was waiting, so port traffic
delays it, never the reverse, until it escalates (below). Scrub reads are queued requests like
any other: a rank in power-down or self-refresh wakes for them, so a short interval keeps idle
ranks awake.

Escalation and the pass bound
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``SCRUB_AGE_LIMIT`` = ``L`` (core cycles, 24 bits, reset 0 = off). A scrub read offered in cycle
``o`` and not taken by cycle ``o + L - 1`` is **escalated** from cycle ``o + L`` until it is
taken: it is raised to normal priority at the read pool's insertion (the transaction scheduler's
scrub port, ``doc/units/txn.rst``, "Read-pool insertion slot"): it claims the next internal
insertion slot even while a port read waits, ahead of a pending read-modify-write read, and while
exactly ``RD_HP_RESERVE + 1`` read entries are free port reads wait for it, so that the last
entry outside the high-priority reserve goes to it. It never takes a reserved high-priority entry:
it enters only while more than ``RD_HP_RESERVE`` entries are free. It enters with class
``NORMAL``. In the pool every scrub read ranks as a normal read from its insertion: the pool's
pick has no level below normal (its levels are priority, grouping and row hit, and a scrub read is
never ``prio`` by its class), so a scrub read in the pool older than ``L`` is already at normal
priority there and the promotion timer applies to it as to any read.

Taken together: an escalated read is in the read pool at the latest one cycle after the first
cycle from ``o + L`` on in which more than ``RD_HP_RESERVE`` read entries are free.

Bound on a pass, with ``L`` > 0 and ``hold_i`` low throughout, for a pass of ``G`` granules
(``G = SCRUB_END - SCRUB_START + 1`` within enabled ranks) at ``SCRUB_INTERVAL`` = ``I``:

* ``T``: the worst time from a scrub read's insertion into the read pool to its result at the
  scrub port: the read pool's worst service time of a normal read (``doc/units/txn.rst``: the
  promotion timer, the read-wait bound of a write drain, refresh) plus the read latency from its
  column command (command path, CL, DFI read path and the ``ELB_DEC_LAT`` = 2 decode stages).
* ``Φ``: the longest run of consecutive cycles in which at most ``RD_HP_RESERVE`` read entries are
  free. Every read in the pool retires within the pool's worst service time, so ``Φ`` is at most
  that time unless high-priority (``HIGH``, ``REG``) port reads refill the reserve as it frees;
  while they keep it full no normal read, port or scrub, can enter (the reserve is theirs), and
  the bound does not hold for that time.

Read ``k`` of the pass is offered at ``o_k`` and taken at ``x_k <= o_k + L + Φ + 1``. The next
offer comes at ``o_(k+1) <= x_k + max(I, T + 1)`` (the interval from the transfer; the room in
flight, two reads, once the result of read ``k - 1``, taken before ``x_k``, has returned). So
consecutive scrub reads are taken at most ``D = max(I, T + 1) + L + Φ + 1`` cycles apart, and a
pass completes (the result of its last read) within

::

   T_pass <= G * (max(I, T + 1) + L + Φ + 1) + T

core cycles of the offer of its first read. Example (``vision_main``, whole capacity ``G = 2^28``,
``I`` = 128,000, ``L`` = 4,096, ``T`` and ``Φ`` a few thousand cycles at most): ``D`` is below
136,200 cycles, a pass within about 25.4 hours at 400 MHz. With ``L`` = 0 a scrub read may wait
indefinitely under a steady port read load (the programmed interval is then a minimum spacing,
not a guarantee).

Counts and status
~~~~~~~~~~~~~~~~~

All counts are 32 bits, saturating at ``2^32 - 1``, zeroed by ``SCRUB_CTRL.CLEAR`` and by
``CNT_CTRL.CLEAR`` (a result in the clearing cycle is lost), counted in the cycle of
``scrub_done_valid_i``:

=====================  ========================================================================
count                  counts
=====================  ========================================================================
``SCRUB_GRANULES``     scrub read results (every granule read, clean or not)
``SCRUB_CE``           scrub read results with ``ce``
``SCRUB_UE``           scrub read results with ``ue``
``SCRUB_PASSES``       results of the last read of a pass (a pass completed); also ``pass_o``
=====================  ========================================================================

``SCRUB_ADDR`` is ``cur``; ``SCRUB_STATUS`` shows ``ACTIVE`` (the scrubber is on), ``WAITING`` (a
read is offered and not yet taken) and ``IN_FLIGHT`` (0 to 2).

Counting of scrub errors: a scrub read's error is one ECC error of the decoder like any other, so
it adds one to ``FAULT_CNT[ECC_CE]`` or ``FAULT_CNT[ECC_UE]`` (safety unit) and one to the error
log's count of its class, and the scrubber adds one to ``SCRUB_CE`` or ``SCRUB_UE``. Each of these
counters counts the error once; ``SCRUB_CE`` and ``SCRUB_UE`` are the part of the decoder's counts
that scrub reads found. The write-back of a corrected line is a write and is not counted; a later
scrub read of that granule finds it clean. A granule that stays uncorrectable is found and counted
again on every pass (software sees it in ``ECC_LAST_ADDR`` each time).

Reset, flush and elaboration checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` clears the offer, the in-flight FIFO, the interval counter and the counts; ``cur`` comes
out of reset as ``SCRUB_START`` (the scrubber is off: ``SCRUB_INTERVAL`` resets to 0). Every taken
read leaves the in-flight FIFO once: with its result, or with ``lost_i`` when the uncorrectable
release of the safety monitor (``doc/units/safety.rst``, "Replay sequence", step 7) frees it with
its data lost. A loss is counted nowhere and retires the oldest entry, one per cycle, in a cycle
without a result (a loss meeting a result waits). So a pass whose last read is lost is not
counted, or is counted at a neighbouring read when an older read's result is still on its way.
``flush_i`` (the init start) clears the interval count and restarts the walk at ``SCRUB_START``,
after an offered read not yet taken (the offer stays valid with its address until the read pool takes it: a stop can leave
it in the handshake), and keeps the in-flight FIFO: a scrub read still queued in the read pool at an uncorrectable stop
issues after the new init (``doc/units/init.rst``, "Second start") and its result is counted
then, once, with its pass flag from the old walk. An init start with scrub reads in flight
outside an uncorrectable stop (not quiesced, against the start's precondition) would keep their
entries with no result to come. Checked at
elaboration: the width of ``dram_addr_t`` equals the configuration's packed address width, which
is at most 32 bits (the width of ``SCRUB_START``).

Timing
~~~~~~

One register stage for the offer and the address: the next address is ``cur + 1`` (a 28-bit
increment) beside the compare with ``SCRUB_END`` and the rank check, then a 2:1 select into
``cur``; the interval counter is a 24-bit decrement with a compare to zero. Each is well within
one core cycle at the ASAP7 slow corner. No path from ``scrub_rd_ready_i`` reaches
``scrub_rd_valid_o`` in the same cycle.

Assertions
~~~~~~~~~~

Offered read held stable until taken; never more than two reads in flight; no result without a
read in flight, no more losses waiting than reads in flight; ``ce`` and ``ue`` never together; no result in the cycle its read is taken when
nothing else is in flight; the interval respected between two transfers.

Error log (``elb_ecc_log``)
---------------------------

The error log takes every record of ``ecc_log_o`` (every CE or UE granule of the decoder: port
reads, scrub reads and, once read-modify-write exists, its internal reads) and keeps:

* the **first** record: captured when the log is empty, held until software writes 1 to
  ``ECC_LOG_STATUS.VALID``; a record while it is held sets ``ECC_LOG_STATUS.OVERFLOW``; a record in
  the clearing cycle is captured (the clear and the capture happen together) and does not set
  ``OVERFLOW``. Registers ``ECC_LOG_STATUS`` (``VALID``, ``UE``, ``OVERFLOW``, ``CLASS``, ``BEATS``,
  ``SYNDROME``), ``ECC_LOG_ADDR_LO`` / ``ECC_LOG_ADDR_HI``; ``UE`` = ``CLASS`` is not CE.
* the **last** record: every record replaces it; ``ECC_LAST_STATUS.VALID`` (W1C) says that a record
  arrived since the last clear (a record in the clearing cycle wins). Registers
  ``ECC_LAST_STATUS`` (``VALID``, ``CLASS``, ``BEATS``, ``SYNDROME``) and ``ECC_LAST_ADDR``. The
  record's fields stay readable after the clear.
* **counts per class**: ``ECC_CNT[c]`` for ``c`` in ``elb_ecc_cls_e`` (0 CE, 1 UE, 2 address, 3
  poison), 32 bits, saturating, zeroed by ``ECC_LOG_CTRL.CLEAR`` and by ``CNT_CTRL.CLEAR`` (a record
  in the clearing cycle is lost). The classes are exclusive: ``ECC_CNT[0]`` equals the decoder's
  CE events and the sum of the other three its UE events (``FAULT_CNT[ECC_CE]`` and
  ``FAULT_CNT[ECC_UE]`` of the safety unit count the same events, so they agree while no counter
  saturated and both were cleared together).
* **interrupt status** ``ECC_IRQ_STATUS`` (W1C, a set in the clearing cycle wins): bit ``c`` (0 to
  3) set by each record of class ``c``; bit 4 ``SCRUB_PASS`` set by ``pass_o`` of the scrubber.
  ``ECC_IRQ_ENABLE`` has the same bits; the level ``irq`` = any bit set in both (registered) joins
  the register block's ``irq`` output. This is a finer view next to the fault interrupt of the
  safety unit (``FAULT_STATUS.ECC_CE`` / ``ECC_UE`` with ``IRQ_ENABLE.FAULT``), which stays the
  interrupt with the architecture's fixed latency; software enables one or the other or both.

Ports
~~~~~

====================  ====  ========================================================================
port                  dir   function
====================  ====  ========================================================================
``clk``, ``rst_n``    in    core clock, reset
``csr_i``             in    ``csr.scrub``: W1C pulses of the three status registers, clear pulse, enables
``cnt_clr_i``         in    ``CNT_CTRL.CLEAR`` pulse
``log_i``             in    ``ecc_log_o`` of ``elb_ecc``: one record per cycle at most (``valid``)
``pass_i``            in    ``pass_o`` of the scrubber
``sts_o``             out   ``elb_ecc_log_sts_t``: first record and overflow, last record and its valid,
                            class counts, interrupt status, interrupt level
====================  ====  ========================================================================

Timing: a record in cycle ``t`` (``log_i.valid``, a result reported as in "Reporting once") is in
the registers and the interrupt status at ``t + 1``, the interrupt level at ``t + 2`` and ``irq``
at ``t + 3`` (the register block's output register). All state is reset (records, counts, status).

Assertions
~~~~~~~~~~

The first record is held while valid and not cleared; the counts never decrease except at a clear;
the interrupt level follows status and enable one cycle later.

What was run (ECC unit)
-----------------------

The tests of this unit run in the CI lists, in both configurations: the top-level ``smoke``,
``ecc_error``, ``ecc_writeback``, ``rmw_ue``, ``rmw_mix``, ``partial_write``, ``scrub``,
``bist_fail``, ``fault_inject_data``, ``fault_inject``, ``fault_detect``, ``refresh_rmw``,
``ca_parity_replay``, ``replay_ecc_once`` and ``idle_read_latency`` (seed 1), the unit
testbenches ``ecc_rmw`` and ``ecc_scrub`` (seeds 1 and 2). ``rmw_mix`` fails in ``vision_main`` on
its latency and rate figures, a listed known failure; figures and results: README, measured
results and verification status.

``scrub`` programs ``SCRUB_AGE_LIMIT`` in its last pass and checks the escalation and the pass bound
under a steady port read load (``doc/testplan.rst``). Scrubbing with CA parity alerts is run by
``replay_ecc_once``. Not run: scrubbing in power-down or self-refresh, the saturation of the 32-bit
counts.
