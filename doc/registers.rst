Elbe-DDRC register map
======================

The register block ``elb_regs`` is an APB4 slave. This document gives the access rules, the
shadowed timing set and its conversion into core cycles, interrupts and fault reporting, the
counters, and the firmware bring-up order; the field tables at the end are generated from the
register table ``rtl/regs/elb_regmap.csv``, which is the single source of the layout (the same
table gives ``rtl/regs/elb_reg_pkg.sv`` and ``sw/elb_ddrc_regs.h``; run
``python3 rtl/regs/gen_regmap.py`` after editing it, ``--check`` verifies the outputs).
The register block's microarchitecture is in ``doc/units/regs.rst``.

.. contents::
   :local:

Access rules
------------

* Address space: ``paddr`` has 12 bits (4 KiB); every register is 32 bits wide at a 4-byte
  aligned offset. ``paddr[1:0]`` is ignored.
* ``pstrb`` is honoured on writes: a byte lane whose strobe is 0 is not written (for a W1C
  field its bits are not cleared; for a WO field the action is not taken unless the lane that
  holds the field's bit is strobed). ``pstrb`` of a read is ignored. ``pprot`` is not decoded.
* Access types: ``RW`` storage, read as written (bits outside the field's width read 0);
  ``RO`` hardware value, writes ignored; ``W1C`` status, a 1 written clears the bit, a 0 leaves
  it; ``WO`` action, the write of a 1 triggers it, reads return 0.
* ``pslverr`` is raised, and the access has no effect (reads return 0), for

  * an offset that is not in the map, and
  * a write to a register all of whose fields are ``RO`` (``ID``, ``HW_CFG``, ``STATUS``,
    ``FAULT_CLASS``, ``ECC_LOG_ADDR_*``, ``ECC_LAST_ADDR``, ``SCRUB_STATUS``, ``SCRUB_ADDR``, the
    counters, ``TRAIN_STATUS``).

  A write to a register that has at least one writable field is accepted: its ``RO`` fields
  ignore the written bits, without error. Reads of any mapped register never raise an error.
* Timing: each access crosses from ``pclk`` into ``core_clk`` and back; ``pready`` is low
  until the answer is back. At 100 MHz ``pclk`` and 400 MHz ``core_clk`` a transfer takes 8 ``pclk``
  cycles from the setup phase to the ``pready`` cycle (6 wait states; measured in the register
  block's smoke test, it varies by one cycle with the clock phases). One access is in flight at a
  time.
* Reset: every register, counter and status bit is reset by the core reset (``core_rst_n``)
  to the value in the tables; the APB bridge is reset by ``presetn``. Both resets are
  asserted together (see ``doc/units/regs.rst`` for what a one-sided reset does).

Units
-----

* ``nCK``: DRAM clock cycles, as the DDR4 standard states the timing parameters (tCK = 0.625 ns
  in ``vision_main``, 1.25 ns in ``dashcam_lite``).
* ``core``: core-clock cycles (400 MHz, 2.5 ns).
* ``bit``: the index of a system (AXI byte) address bit, 0 to 63.
* ``count``: a number of items.

Shadowed timing set and apply
-----------------------------

The registers ``T_*``, ``DFI_*`` (``0x100`` to ``0x190``) form the shadowed timing set. A write
to them changes only the shadow copy, which reads back as written. The active values that the
units use (``csr.tm`` and ``csr.dfi`` of ``elb_pkg::elb_csr_t``) change only at a commit:

1. An apply is requested by writing 1 to ``TIMING_APPLY.REQ``, by writing 1 to
   ``INIT_CTRL.START``, and once after reset (the reset values are applied without a request).
   ``TIMING_APPLY.PENDING`` is 1 from the request to the commit.
2. The apply engine converts every value into core cycles (below), one field at a time, into a
   staging set; a write to any shadow register during the conversion, or after it and before the
   commit, restarts the conversion from the first field, so the staging set always matches one
   shadow state.
3. Commit: all active values are replaced in one core cycle. A ``TIMING_APPLY.REQ`` commits only
   while the channel is quiesced, as the power-state manager defines it (``doc/units/power.rst``,
   "Quiesced state"): the Q-channel has accepted a quiesce, or the transaction pools are empty,
   every rank is idle (all banks precharged and their tRP elapsed, or in power-down or
   self-refresh), the DFI data paths are idle, no AXI burst is unanswered and no power-state
   change is under way; the request waits as long as the channel is busy. An ``INIT_CTRL.START`` (and the
   apply after reset) commits without waiting for a quiesced channel: initialization resets the
   DRAM (what software does before a start: ``doc/units/init.rst``, "Second start").
4. After a commit ``TIMING_APPLY.APPLIED`` = 1 until the next write to a shadow register, and
   ``IRQ_STATUS.APPLY_DONE`` is set (not for the apply after reset).

The conversion takes 5 core cycles per value (34 values: 170 core cycles, under 45 ``pclk``
cycles); software may poll ``TIMING_APPLY.PENDING``.

Conversion into core cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every ``csr.tm`` field is the minimum distance, in core cycles, between the two commands it links:
a value ``v`` means the second command may issue ``v`` core cycles after the first (0 or 1: the next
cycle). Let ``R`` = ``CFG.dfi_ratio`` (DRAM clocks per core cycle, a power of two), ``PR`` =
``CFG.row_phase`` and ``PC`` = ``CFG.col_phase`` (the fixed DFI phases of row and column commands).
A first command on phase ``p1`` in core cycle ``c1`` and a second on phase ``p2`` in cycle ``c2`` are
``(c2 - c1) * R + (p2 - p1)`` DRAM clocks apart, so a constraint of ``n`` nCK holds exactly when

   ``v = max(1, ceil((n - d) / R))``,  ``d = p2 - p1``,

computed as ``(n - d + R - 1) >> log2(R)`` (no divider), saturated at the field's maximum (255 for
8-bit fields, 65535 for 16-bit ones). The phase distance ``d`` of each kind of pair:

==============================  =====================  ===============  ================
pair                            ``d``                  ``vision_main``  ``dashcam_lite``
==============================  =====================  ===============  ================
row to row, column to column    0                      0                0
row to column (ACT to RD)       ``PC - PR``            +2               +1
column to row (RD to PRE)       ``PR - PC``            -2               -1
row to any command              ``min(0, PC - PR)``    0                0
==============================  =====================  ===============  ================

"Row to any" is used where the following command can be a row or a column command; the smaller
distance is the safe one. Maintenance commands (MRS, REF, ZQ, power-down and self-refresh
transitions) use the row slot. Composite values are summed in nCK first, then converted once.
With ``RL = AL + CL + PL`` and ``WL = AL + CWL + PL`` (nCK) and BL/2 = 4 (BL8 only):

==============  ==============================  ========  ====  ====
``csr.tm``      sum in nCK                      pair      VM    DL
==============  ==============================  ========  ====  ====
``rcd``         tRCD - AL (posted CAS)          row-col   5     11
``rp``          tRP                             row-row   6     11
``ras``         tRAS                            row-row   13    26
``rc``          tRC                             row-row   19    37
``rtp``         AL + tRTP                       col-row   4     7
``wtp``         WL + 4 + tWR                    col-row   12    23
``rda_act``     AL + tRTP + tRP                 col-row   9     18
``wra_act``     WL + 4 + tWR + tRP              col-row   17    34
``rrd_s``       tRRD_S                          row-row   1     2
``rrd_l``       tRRD_L                          row-row   2     4
``faw``         tFAW                            row-row   9     17
``ccd_s``       tCCD_S                          col-col   1     2
``ccd_l``       tCCD_L                          col-col   2     4
``wtr_s``       WL + 4 + tWTR_S                 col-col   6     12
``wtr_l``       WL + 4 + tWTR_L                 col-col   8     16
``rtw``         RL + 4 + RTW gap - WL           col-col   3     6
``rd_rd_rank``  4 + tRTRS                       col-col   2     3
``wr_wr_rank``  4 + tRTRS                       col-col   2     3
``rd_wr_rank``  RL + 4 + tRTRS - WL             col-col   3     6
``wr_rd_rank``  WL + 4 + tRTRS - RL             col-col   1     1
``mrd``         tMRD                            row-row   2     4
``mod``         tMOD                            row-any   6     12
``xp``          tXP                             row-any   3     5
``cke``         tCKE                            row-row   2     4
``zqcs``        tZQCS                           row-any   32    64
``rfc``         tRFC                            row-any   140   280
``refi``        tREFI rounded down (see below)  interval  1560  3120
``xpr``         tXPR                            row-any   144   288
``xs``          tXS                             row-any   144   288
``xsdll``       tXSDLL                          row-any   256   512
``zqinit``      tZQinit                         row-any   256   512
``zqoper``      tZQoper                         row-any   128   256
==============  ==============================  ========  ====  ====

VM and DL are the results for the reset values (DDR4-3200 nCK values, see the tables) in
``vision_main`` (R = 4, PR = 0, PC = 2) and ``dashcam_lite`` (R = 2, PR = 0, PC = 1); in
``dashcam_lite`` software programs the DDR4-1600 values, which give smaller results. tREFI is an
interval that must not be exceeded, so it is rounded down: ``max(1, n >> log2(R))``. A difference that comes out at or
below zero (for example ``wr_rd_rank`` when RL exceeds WL + 4 + tRTRS) gives 1.

Write CRC (``DFI_CTRL.WR_CRC_EN`` of the shadow set). With it set, the jobs of the distances
that start at a write, ``wtp``, ``wra_act``, ``wtr_s``, ``wtr_l``, ``wr_wr_rank`` and
``wr_rd_rank``, add ``R`` nCK to their sum before the conversion: 1 nCK because the 10-UI burst
(BL8 with CRC) ends 5 nCK after the write's data start instead of 4, and up to ``R - 1`` nCK
because the command scheduler may place a write up to ``R - 1`` phases after the column phase
(``doc/units/cmd.rst``, "Write bursts with CRC"). So each of them is one core cycle longer, and
tWR, tWTR_S/L and the turnarounds after a write are counted from the end of the 10-UI burst of a
write on any phase. Software programs the DDR4 values of the timing registers as without CRC
(tWR_CRC_DM and tWTR_*_CRC_DM where it also enables DM) and MR2 A12 itself. With the bit clear
the conversion is the one above, unchanged. ``ccd_l`` is not changed (the scheduler adds the
cycle to write-to-write in one bank group); ``ccd_s`` must stay at or below 5 nCK.

The DFI fields of ``csr.dfi`` stay in their own units and are committed with the timing set:
``wrlat`` = ``DFI_WRLAT``, ``wrdata`` = ``DFI_WRDATA``, ``rddata_en`` = ``DFI_RDDATA_EN`` (nCK; the DFI
unit splits them into cycle and phase), ``rdlat_max`` = ``DFI_RDLAT_MAX`` (core cycles),
``rl`` = AL + CL + PL and ``wl`` = AL + CWL + PL (nCK, saturated at 255), ``parity_en``,
``wr_crc_en`` and the ODT fields from ``DFI_CTRL``. Software keeps ``T_CL``, ``T_CWL``, ``T_AL`` and ``T_PL`` equal to what it
programs into MR0, MR2, MR1 and MR5: the hardware never reads an MR value for timing.

Mode registers
--------------

``MR[r][n]`` holds the 18-bit value driven on A17..A0 by the MRS to mode register ``n`` of rank
``r``. No MR bit is set, forced or checked by hardware: every value comes from these registers
(including burst length, CL, CWL, AL, parity latency, DLL, ODT and drive settings). They are not
shadowed; the init sequencer reads them while it issues the MRS commands, so software writes them
before ``INIT_CTRL.START``.

Status, interrupts and faults
-----------------------------

* ``STATUS`` shows ``init_busy``, ``init_done`` and ``train_done`` of the init sequencer, the
  quiesced condition of the channel (as defined for the apply) and a pending apply.
* ``IRQ_STATUS`` (W1C): ``INIT_DONE`` and ``TRAIN_DONE`` are set on the rising edge of the
  sequencer's done and training-done outputs, ``APPLY_DONE`` on a requested commit. Its ``FAULT``
  field is a read-only copy of ``FAULT_STATUS``.
* ``FAULT_STATUS`` (W1C): one bit per fault class ``elb_pkg::elb_fault_e``, kept in the safety
  monitor and set by any detector bit of the class; a detector bit in the same cycle as the clear
  wins (the bit stays set).
* ``FAULT_STATUS.INIT`` is set by the init sequencer when the grant of one of its MRS, ZQCL or
  training commands, the data of a training MPR read, the end of a training refresh window or of
  an alert sequence during training is missing for ``INIT_TIMEOUT.VALUE`` core cycles (0 = no
  timeout), when a training step fails on a lane, and when a CA parity alert during training
  comes after ``REPLAY_CTRL.RETRY_MAX`` repeats of the step in flight or ends uncorrectable; the
  sequencer then stops in its error state until the next ``INIT_CTRL.START``
  (``doc/units/init.rst``). A late ``dfi_init_complete`` is not an ``INIT`` fault: its one
  detector is the safety monitor's ``INIT`` watchdog (``DFI_TMO_INIT``, reset 2^22 - 1 core
  cycles), which sets ``FAULT_STATUS.DFI_TIMEOUT`` and ``WDOG_STATUS.INIT``.
* ``FAULT_CNT[c]``: number of events of class ``c``, saturating at 2^32 - 1; several detectors of
  one class in one cycle (for instance two ports) count as several events.
* ``FAULT_CLASS`` gives each class's kind: uncorrectable classes (``elb_pkg::ELB_FAULT_IS_UE``) drive
  ``fault_ue``, the others ``fault_ce``; the kind of ``FIREWALL`` (bit 12) is programmed in
  ``FW_CTRL.FAULT_UE`` (below, "Address firewall").
* Outputs: ``fault_ce`` = any set ``FAULT_STATUS`` bit of a correctable class, ``fault_ue`` = any set
  bit of an uncorrectable class, ``irq`` = any bit set in both ``{FAULT_STATUS, IRQ_STATUS[2:0]}`` and
  ``IRQ_ENABLE``, or in both ``ECC_IRQ_STATUS`` and ``ECC_IRQ_ENABLE`` (error log, below), or
  the interference monitor's boost level, or ``RHM_STATUS.ALARM`` with ``RHM_CTRL.IRQ_EN``
  (activation counting, below). All three are registered and stay high until software clears the status (or the
  enable, for ``irq``). Latency: a detector pulse in core cycle ``t`` shows on ``fault_ce`` /
  ``fault_ue`` at ``t + 3`` (input register, status register, output register of the safety
  monitor) and on ``irq`` at ``t + 4`` (the register block's output register), within the 8-cycle
  bound of the architecture.
* Safety monitor registers (offsets 0x804 to 0x884: CA parity replay, DFI watchdogs, error
  injection, RAM parity, boot self-test, ALERT_n classification, write-CRC retry):
  ``doc/units/safety.rst``, "Registers" and "Write-CRC retry".
* ``FAULT_STATUS.WRITE_CRC`` (class 13): with the write-CRC retry off (``CRC_CTRL.RETRY_EN`` = 0,
  reset) an ALERT_n pulse classified as write CRC, uncorrectable (``doc/units/safety.rst``,
  "ALERT_n classification"); with the retry on, a retry sequence that saw a write-CRC pulse, as
  a correctable fault when it succeeded and as an uncorrectable one when it passed
  ``CRC_CTRL.RETRY_MAX``; the kind stays uncorrectable after such a fault until software clears
  the status bit (``doc/units/safety.rst``, "Write-CRC retry"). ``FAULT_CLASS.UE`` bit 13 shows
  the kind; at reset it reads ``0x2BD6``.
* Write CRC injection (``INJ_CRC`` 0x844, ``INJ_CRC_STATUS`` 0x848; ``doc/units/dfi.rst``, "Write
  CRC and the 10-UI burst"): ``INJ_CRC.ARM`` arms the inversion of the CRC of the next
  ``INJ_CRC.COUNT`` writes issued with ``DFI_CTRL.WR_CRC_EN``, in the byte lanes of
  ``INJ_CRC.LANES``; not shadowed, it acts at once.
* ECC error log and patrol scrubber (offsets 0x034 to 0x03C and 0xC40 to 0xCFF): below, "ECC
  error log" and "Patrol scrubber"
* Read-modify-write and write-back (offsets 0xC00 to 0xC14): partial writes always become
  read-modify-writes; ``RMW_CTRL.WB_EN`` and ``WB_QUOTA`` govern only the write-back of corrected
  data (``WB_QUOTA`` = 0 also turns it off; it resets to 4, the depth of the write-back queue,
  so that every queued write-back can hold its slot). The slots of the write-back requester come
  from the
  same write data SRAM as the ports' (``PORT_CFG.WR_QUOTA``): software keeps the sum of the quotas
  that it wants guaranteed at or below the slots of the configuration. ``RMW_STATUS.WAIT`` is at
  most 4 (the read-modify-write bound, ``doc/units/txn.rst``, "Read-modify-write"). The counters
  clear with ``CNT_CTRL.CLEAR``.

Address firewall
----------------

Offsets 0xE00 to 0xF3F. The firewall checks every granule of every port against a table of
regions before it can reach the scheduler (``doc/units/port.rst``, "Firewall", gives the decision
rules and the timing).

* **Regions**: ``FW_CTRL.REGIONS`` regions (16 in ``vision_main``, 8 in ``dashcam_lite``); region
  ``r`` is ``FW_BASE[r]``, ``FW_LIMIT[r]`` and ``FW_ATTR[r]`` at 0xE00 + 16 r. The registers of
  regions at or above ``FW_CTRL.REGIONS`` read 0 and ignore writes. ``FW_BASE`` and ``FW_LIMIT``
  hold 4 KB page numbers (system address bits 39:12; the limit is the region's last page,
  inclusive); ``FW_BASE[0]`` and ``FW_LIMIT[0]`` read 0 and ignore writes, as region 0 is the
  background and contains every address. A region with ``LIMIT < BASE`` contains nothing.
* **Decision** per granule: the highest-numbered region with ``FW_ATTR.EN`` set that contains the
  granule decides; it allows a read of port ``p`` when ``FW_ATTR.RD`` bit ``p`` is set, a write
  when ``FW_ATTR.WR`` bit ``p`` is set, and only a secure access (AxPROT[1] = 0) when
  ``FW_ATTR.SEC`` is set. No enabled region: denied. Addresses are system (AXI) addresses,
  before the address map.
* **Reset**: region 0 enabled with every permission and ``SEC`` = 0, the other regions disabled,
  no lock: the firewall is open and allows everything.
* **Denied access**: a read granule returns data 0 with SLVERR on its beats, a write granule is
  not written and its burst's BRESP is SLVERR. Neither reaches DRAM.
* **Effect of a write**: the region registers are not shadowed; a write takes effect in the core
  cycle after the register file performs it. Granules already checked keep their verdict; a burst
  in progress may be checked partly against the old and partly against the new table (software
  stops a port's traffic for a clean switch).
* **Locks**: ``FW_ATTR[r].LOCK`` locks the three registers of region ``r``; ``FW_CTRL.LOCK``
  locks every region register and ``FW_CTRL``. The write that sets a lock bit takes effect with
  all its fields; from then on writes to the locked registers are ignored until the core reset,
  are answered without ``pslverr``, and each one increments ``FW_LOCK_CNT`` (saturating; cleared
  only by reset, not by ``CNT_CTRL.CLEAR``).
* **Violation log**: ``FW_FIRST_*`` records the first violation after a clear and holds it,
  ``FW_LAST_*`` the latest one; both are valid while ``FW_LOG_STATUS.VALID`` is 1. A record has
  the system byte address of the denied granule's first beat (AxADDR for a burst's first
  granule), the port, the AXI ID, the direction, the deciding region and AxPROT. Violations of
  several ports in one core cycle are ordered port 0 read, port 0 write, port 1 read, and so on:
  the first in that order may become ``FW_FIRST``, the last becomes ``FW_LAST``. ``FW_CNT`` counts
  every violation (a violation is one denied granule), saturating. Writing 1 to
  ``FW_LOG_STATUS.VALID`` clears ``VALID`` and ``FW_CNT``; a violation in the cycle of the clear
  is logged after it. ``CNT_CTRL.CLEAR`` does not clear ``FW_CNT`` (it clears ``FAULT_CNT[12]``).
* **Fault and interrupt**: a violation is fault class ``FIREWALL`` (``FAULT_STATUS`` bit 12,
  ``FAULT_CNT[12]``, one event per port and cycle). Its class is programmable:
  ``FW_CTRL.FAULT_UE`` = 0 (reset) makes it correctable (``fault_ce``), 1 uncorrectable
  (``fault_ue``); ``FAULT_CLASS.UE`` bit 12 shows the setting. Its interrupt is the fault
  interrupt, enabled by ``IRQ_ENABLE.FAULT`` bit 12 (register bit 28), cleared through
  ``FAULT_STATUS``. A change of ``FAULT_UE`` while ``FAULT_STATUS.FIREWALL`` is set moves the
  level from one output to the other three cycles later.
* **Programming order**: regions 1 and up first (base, limit, then the attributes with ``EN``),
  then region 0's attributes if the background is to be narrowed (for example ``RD`` = ``WR`` = 0
  for deny-by-default), then the locks. Programming while the ports are disabled (before
  ``PORT_EN``) avoids any access seeing a half-written table.

Activation counting
-------------------

Offsets 0xF40 to 0xFEF (``doc/units/rhm.rst`` gives the tracker, the guarantee and the latency).
``RHM_CTRL.EN`` (reset 0: off) counts every issued ACT except victim-refresh ACTs in a per-bank
table of K rows (8 in ``vision_main``, 4 in ``dashcam_lite``) with a spillover count; a tracked
row whose count reaches ``RHM_THRESHOLD`` (reset 2048) triggers a mitigation of
``RHM_CTRL.MODE``: 0, a victim refresh (ACT and PRE to rows r - 1 and r + 1, and r - 2 and r + 2
with ``RHM_CTRL.BLAST`` = 2, clipped at row 0 and the last row), or 1, one extra REF to the rank.
The tables of a rank are reset every ``RHM_WINDOW`` refresh intervals of that rank (reset 8192).
A row that receives ``RHM_THRESHOLD + floor(W / (K + 1))`` ACTs in one window, ``W`` being the
ACTs of its bank in that window, is always mitigated.

* Every trigger sets ``RHM_STATUS.ALARM`` (W1C), increments ``RHM_ALARM_CNT`` and records
  ``RHM_LAST_ROW`` and ``RHM_LAST_BANK``; with ``RHM_CTRL.IRQ_EN`` the alarm raises ``irq`` five
  core cycles after the triggering ACT's issue.
* A trigger of a row whose request is queued and not started is merged (``RHM_MERGE_CNT``); no
  request is dropped. ``RHM_STATUS.PEND`` shows per rank that a request is queued or running.
* ``RHM_VIC_CNT`` counts victim ACT/PRE pairs, ``RHM_XREF_CNT[r]`` the extra REFs of rank ``r``
  (not counted in ``REF_CNT``). ``RHM_ACT_CNT[b]`` holds the ACTs of flat bank ``b`` in the last
  completed window of its rank.
* ``CNT_CTRL.CLEAR`` zeroes the four counters and clears ``RHM_LAST_BANK.VALID``; an
  ``INIT_CTRL.START`` clears the tables and any pending request (the DRAM is reset).
* The fields are not shadowed. Victim ACTs do not count in ``ROW_MISS_CNT`` or the statistics.

Counters
--------

``PORT_RD_CNT[p]`` (read granules delivered with data into port ``p``'s return buffer; a
timed-out granule is not counted), ``PORT_WR_CNT[p]`` (write granules of port ``p`` issued to
DRAM), ``ROW_HIT_CNT`` and ``ROW_MISS_CNT`` count the event
pulses of ``elb_pkg::elb_event_t``; they wrap at 2^32. Ports at or above ``HW_CFG.NUM_PORTS`` read 0.
``CNT_CTRL.CLEAR`` clears all counters, fault counters included (an event in the clearing cycle is
lost). A row hit is a column command to a bank that has served a column command since its last
ACT; a row miss is an ACT for a queued request (``doc/units/bank.rst``, ``row_hit_o``).

ECC error log
-------------

The error log (``doc/units/ecc.rst``, "Error log") takes every ECC error the decoder reports, from
port reads, scrub reads and internal reads alike, with its DRAM address, beats in error, the
syndrome of the first beat in error and its class:

=====  ================  =====================================================================
code   class             decoded from the eight beat syndromes
=====  ================  =====================================================================
0      corrected (CE)    a single-bit error corrected in one or more beats, no uncorrectable
                         beat
1      uncorrectable     any other uncorrectable pattern (double-bit and multi-bit errors)
2      address mismatch  every beat's syndrome is a nonzero element of the address-fold space:
                         the data was read from a different row, column, bank or rank than it
                         was written to, or its beats came in the wrong positions
3      poison            every beat carries the poison pattern: the granule was written poisoned
=====  ================  =====================================================================

Classes 1 to 3 are the fault class ``ECC_UE``, class 0 is ``ECC_CE``.

* First record: ``ECC_LOG_STATUS``, ``ECC_LOG_ADDR_LO`` / ``HI``. Captured while ``VALID`` = 0 and
  then held; a later error sets ``OVERFLOW``; writing 1 to ``VALID`` clears ``VALID`` and
  ``OVERFLOW`` and re-arms the record (an error in the clearing cycle is captured).
* Last record: ``ECC_LAST_STATUS``, ``ECC_LAST_ADDR``. Every error replaces it; ``VALID`` says one
  arrived since software last wrote 1 to it (an error in the clearing cycle wins).
* Counts: ``ECC_CNT[c]`` per class, 32 bits, saturating, zeroed by ``ECC_LOG_CTRL.CLEAR`` and
  ``CNT_CTRL.CLEAR``. ``ECC_CNT[0]`` counts the same events as ``FAULT_CNT[ECC_CE]``, and
  ``ECC_CNT[1] + ECC_CNT[2] + ECC_CNT[3]`` the same as ``FAULT_CNT[ECC_UE]``.
* Interrupts: ``ECC_IRQ_STATUS`` (W1C) has one bit per class, set by every error of the class, and
  ``SCRUB_PASS``, set when the scrubber completes a pass; ``ECC_IRQ_ENABLE`` has the same bits.
  A set bit with its enable raises ``irq`` three core cycles after the error record (four after
  the decode stage's input), one cycle before the fault interrupt of ``FAULT_STATUS`` would.

Addresses in the log, in ``INJ_ADDR`` and in the scrubber registers are packed DRAM granule
addresses ``{rank, bg, ba, row, col}``, right-aligned, with ``col`` the granule column (DRAM column
bits 9:3): ``vision_main`` bits 6:0 column, 22:7 row, 24:23 bank, 26:25 bank group, 27 rank;
``dashcam_lite`` bits 6:0 column, 22:7 row, 24:23 bank, 25 bank group, 26 rank (always 0).

Patrol scrubber
---------------

The scrubber (``doc/units/ecc.rst``, "Patrol scrubber") reads the granules from ``SCRUB_START`` to
``SCRUB_END`` (packed addresses, granule column fastest) one every ``SCRUB_INTERVAL`` core cycles at
the lowest read priority, at most two in flight, and wraps to ``SCRUB_START`` after ``SCRUB_END``
or when the next granule lies in a rank that is not enabled. It runs while ``SCRUB_INTERVAL`` is
nonzero, ``INIT_CFG.ECC_EN`` is set and the controller is initialized, and pauses while a quiesce
or a timing apply is under way. Writing ``SCRUB_INTERVAL`` = 0 stops it: no new read is offered,
and the reads taken or offered before (at most two) still complete and are counted, so the counts
include the reads of a pass that had begun; turned on again, it starts at ``SCRUB_START``. At an
uncorrectable stop a scrub read whose data is lost is counted nowhere; one still queued issues
after the new init and is counted then. A corrected granule is written back with its corrected data by the
write-back requester; an uncorrectable one is logged and reported as ``ECC_UE``. ``SCRUB_ADDR`` is
the next granule, ``SCRUB_PASSES``, ``SCRUB_GRANULES``, ``SCRUB_CE`` and ``SCRUB_UE`` count
completed passes, results, and corrected and uncorrectable results (saturating; zeroed by
``SCRUB_CTRL.CLEAR`` and ``CNT_CTRL.CLEAR``). A scrub read's error is also counted once by
``FAULT_CNT`` and ``ECC_CNT``, like any read's. To scrub the whole memory once per period ``T``
(core cycles) of ``G`` granules, software programs ``SCRUB_INTERVAL = floor(T / G)``; for
``vision_main`` (``2^28`` granules) once a day that is 128,000 (``SCRUB_START`` = 0, ``SCRUB_END`` =
``0x0FFF_FFFF``). Under port read load a scrub read waits only while no port read does, unless
``SCRUB_AGE_LIMIT`` (core cycles) is nonzero: a read that has waited that long is raised to normal
priority at the read pool, so that a pass completes within the bound of ``doc/units/ecc.rst``,
"Escalation and the pass bound" (``G * (max(SCRUB_INTERVAL, T + 1) + SCRUB_AGE_LIMIT + Φ + 1) +
T``, with ``T`` the read's worst service time and ``Φ`` the longest time the read pool keeps no
more than ``RD_HP_RESERVE`` entries free). The raised read never takes a reserved high-priority
entry. For the daily pass above, ``SCRUB_AGE_LIMIT`` = 4,096 keeps the pass within about
25.4 hours.

Transaction scheduler: grouping and drain runs
----------------------------------------------

``SCHED_CTRL.PICK_MODE`` = 1 selects source grouping: in each bank the scheduler keeps serving row
hits of the source (port, AXI ID, read or write) it served last, for up to ``SCHED_GROUP.CAP``
consecutive column commands; then the other sources of that bank go first, and the count starts
again with the next source served. High-priority reads stand outside the cap. ``CAP`` = 0 or
``PICK_MODE`` = 0 give the first-ready, oldest-first order (row hits ahead of the oldest request).

Writes drain in runs: a run starts when ``SCHED_WM.HI`` writes are queued and ends when at most
``SCHED_WM.LO`` remain, or earlier when one of the two limits of ``SCHED_DRAIN`` is reached:
``MAX_WRITES`` write column commands in the run, or ``RD_WAIT`` core cycles during which a normal
read was waiting. After a run ended by a limit, the reads queued at that moment are served before
the next run starts. A value of 0 turns the limit off (the reset state, in which reads below high
priority wait for the promotion timer while writers keep the pool above ``LO``). With ``RD_WAIT`` =
``T`` the wait a normal read spends behind a run is bounded by ``T`` plus a few cycles of the
scheduler and the writes already handed to the command scheduler (``doc/units/txn.rst``,
"Read-wait bound"). ``SCHED_STATUS`` shows whether a run is in progress and the pool occupancy.
ODT per target rank
-------------------

``DFI_CTRL`` gives, for each target rank ``t`` of a write and of a read, the ranks whose ODT pin is
driven (``ODT_WR_MAP`` / ``ODT_RD_MAP``, bit ``2t + r`` for rank ``r``), when the pin rises after the
command (``ODT_*_DELAY``, nCK) and for how long (``ODT_*_LEN``, nCK). The DRAM adds its own ODT
latency (DODTLon = WL - 2), so the values are relative to the command. For a two-rank DDR4
system the usual setting is: a rank terminates its own writes (``ODT_WR_MAP`` = ``0x9``, delay 0,
length 6 = ODTH8 with a 1 nCK preamble; the written rank uses RTT_WR by dynamic ODT) and the
other rank terminates during a read (``ODT_RD_MAP`` = ``0x6``, delay RL - WL = CL - CWL, length
6, which puts RTT_NOM on from RL - 2 to RL + 4 around the read burst). A single-rank system
sets ``ODT_WR_MAP`` = ``0x1`` and ``ODT_RD_MAP`` = 0. The fields are shadowed: they change with the
timing set at an apply. MR1 (RTT_NOM), MR2 (RTT_WR) and MR5 (RTT_PARK) set the termination values.

Statistics counters
-------------------

The statistics counters (``STAT_*``, offsets ``0x900`` to ``0xBFF``) are defined in
``doc/units/regs.rst``, "Statistics counters". Software reads a consistent set: write
``STAT_CTRL.SNAP`` (with ``CLEAR_ON_SNAP`` set to make each snapshot one interval), then read the
snapshot registers, which hold until the next snapshot. The latency buckets use the edges
``STAT_LAT_EDGE[0..6]`` (core cycles, rising). ``STAT_SAT`` shows, per group, a counter that
reached its maximum since the last clear; a saturated counter stays at the maximum.
``sw/elb_ddrc_drv.c`` has ``elb_ddrc_stat_read()``, which takes a snapshot and reads the set.

Training
--------

The init sequencer trains after ZQCL and the ECC boot self-test (``doc/units/init.rst``,
"Training sequencer"), unless ``INIT_CFG.SKIP_TRAINING`` = 1 (the reset value is 0) or
``TRAIN_CTRL`` enables no step. Every populated rank (``INIT_CFG.RANK_EN``) is trained, one after
the other; the PHY keeps one delay set per rank and uses the set of the rank a command selects by
its chip select. ``TRAIN_TAP[l][r]`` holds the three delay taps of byte lane ``l`` of rank ``r``
(lanes at or above ``HW_CFG`` lanes and ranks at or above ``HW_CFG.NUM_RANKS`` are not driven) that
the PHY uses: software writes them (RW storage, read as written) as the programmed values or
override, and a training step that passes on every lane of rank ``r`` loads its field of every
lane of that rank with the trained value, so that the register then reads the trained taps.
Rank ``r``'s block of ``TRAIN_TAP`` is at 0x2D0 + 0xB00 r (lane ``l`` at + 4 l: rank 0 at 0x2D0
to 0x2F0, rank 1 at 0xDD0 to 0xDF0) and of ``TRAIN_EYE`` at 0xD00 + 0x80 r; software reads a
rank's results by reading its block. A skipped or disabled step leaves its fields as programmed; a later
software write overrides a trained value at once. Software therefore programs ``TRAIN_TAP``
before ``INIT_CTRL.START`` only for the steps it skips. ``TRAIN_STATUS`` gives the step and,
after a fault, the failing rank (``RANK``) and lanes (``ERROR_LANES``) with the step they failed
(``*_FAIL``), a timeout flag or an alert flag (``ALERT``: a CA parity alert during training beyond
``REPLAY_CTRL.RETRY_MAX`` repeats of a step; ``REPEATS`` counts the repeated steps of the run),
all cleared at the next start; a fault also sets ``FAULT_STATUS.INIT``, ends the sequence in its error state and keeps
``STATUS.INIT_DONE`` and ``STATUS.TRAIN_DONE`` low (``IRQ_STATUS.TRAIN_DONE`` is set only when
every enabled step has passed on every populated rank). ``TRAIN_EYE[l][r]`` shows the edges of
lane ``l``'s read eye on rank ``r`` (0 for a lane at or above ``HW_CFG`` lanes) and ``TRAIN_CYCLES``
the length of the last training run, all ranks, in core cycles.

Power states
------------

``PD_IDLE`` and ``SR_IDLE`` count core cycles in which no request for the rank is queued; at
``PD_IDLE`` the rank enters precharge power-down, at ``SR_IDLE`` self-refresh (from power-down
through its exit). 0 turns either off (the reset value). A queued request wakes the rank; the
command scheduler holds it for tXP (``T_XP``) or tXS / tXSDLL (``T_XS``, ``T_XSDLL``) after the
exit. ``PWR_LP.EN`` stops the DRAM clock of a rank in self-refresh ``PWR_TIMING.CKSRE`` cycles
after SRE and runs the DFI low-power handshake while every populated rank is in self-refresh;
``RESP`` bounds the PHY's acknowledge (no acknowledge: requests withdrawn, the ranks stay in
self-refresh), ``WAKE_MAX`` the fall of the acknowledge at exit (beyond it ``FAULT_STATUS``
``DFI_TIMEOUT``). ``QUIESCE_CTRL.SR`` puts every populated rank into self-refresh when the SoC
quiesces the controller through the Q-channel. ``PWR_STATUS`` shows the states, ``PWR_PD_CYC``,
``PWR_SR_CYC``, ``PWR_PD_CNT`` and ``PWR_SR_CNT`` the residency in core cycles and the entries per
rank (cleared by ``CNT_CTRL.CLEAR``).

Port arbiter QoS
----------------

Minimum-bandwidth regulators (``doc/units/arb.rst``, "Minimum-bandwidth regulator"): one per port
and direction, ``QOS_REG_RD[p]`` and ``QOS_REG_WR[p]``, over the common window
``QOS_REG_WINDOW.CYCLES``. A regulator with ``EN`` = 1 and ``RATE`` = R grants its port R
granules per window above every QoS class while the port has requests waiting; ``BURST`` is the
number of tokens the port may save while idle. The guarantee holds when every enabled
regulator of a direction has ``RATE`` at most ``WINDOW / NP`` (with six ports and a window of
1024 cycles: 170 granules, 16.6 % of the channel, per port and direction); a display port that
needs ``X`` GB/s at 64-byte granules and 400 MHz programs ``RATE = ceil(X / 25.6 * WINDOW)``.
Regulated reads are granted into the read entries reserved by ``RD_HP_RESERVE`` like high-class
reads. A ``RD_HP_RESERVE`` at or above the read-pool size (64 in ``vision_main``, 8 in
``dashcam_lite``) acts as the pool size minus one: normal and low reads then enter an empty pool
only. ``QOS_REG_RD_CNT[p]`` / ``QOS_REG_WR_CNT[p]`` count the granules granted under
regulation (saturating, cleared by ``CNT_CTRL.CLEAR``).

Interference monitor (``doc/units/arb.rst``, "Interference monitor"): over each window of
``QOS_INTF_WINDOW.CYCLES`` the monitor counts per port the row hits the port would have had alone
(``QOS_INTF_CNT[p].ALONE``, from its shadow open-row table) and the row hits it got
(``SHARED``); ``QOS_INTF_GAP[p]`` is their difference. With ``QOS_INTF_CTRL.EN`` = 1 a port whose
gap exceeds ``QOS_INTF_THRESHOLD`` (granules per window) is boosted by one QoS class for the
next window (``QOS_INTF_STATUS.BOOST``). ``QOS_INTF_CTRL.IRQ_EN`` requests an interrupt level
while a port is boosted (status ``sts.qos.irq``; see the unit specification for the state of its
connection to ``irq``).

Address map defaults
--------------------

The reset values of ``MAP_*`` are the recommended DDR4 map of ``vision_main`` (64-byte granules,
two ranks of four bank groups of four banks, 16-bit rows, 16 GiB), so that software that never
programs the map gets bank-group interleaving and bank hashing:

=====================  ======================  ================================================
DRAM address bits      system address bits     why
=====================  ======================  ================================================
granule offset         5:0                     not mapped (one granule, 64 B)
bank group 1:0         7:6                     consecutive granules alternate bank groups, so
                                               a stream issues its column commands at tCCD_S
granule column 6:0     14:8                    a row of a bank holds 128 granules (8 KiB)
bank 1:0               16:15                   one row index spans all 16 banks of a rank
                                               (128 KiB)
row 15:0               32:17                   the row index above the banks
rank                   33                      highest: each rank holds one half of the space
                                               (8 GiB), so the ranks' refreshes and
                                               power-downs touch separate halves
=====================  ======================  ================================================

XOR hashing is enabled on all four bank bits with low row bits: ``BG0 ^= row[0]``,
``BG1 ^= row[1]``, ``BA0 ^= row[3]``, ``BA1 ^= row[4]`` (``MAP_XOR`` = ``0x8483_8180``). Buffers
whose addresses differ by 128 KiB or 256 KiB (the same bank and column without hashing) fall into
different bank groups, and buffers placed at different 1 MiB and 2 MiB multiples, the usual
placement of frame buffers, fall into different banks, so that streams at the same offset of
different buffers do not queue on one bank; the hash is a bijection and the row bits are
unchanged. Buffers whose addresses differ only in row bit 2 (512 KiB) or at or above bit 22
(4 MiB) keep the same bank for the same offset: software that places several streams there
programs a map that spreads them (the camera tests' firmware settings, with frames spread over
ranks and hashed bank bits, are such an example). Capacity 16 GiB.

The camera mix with this map and its six frame regions at 0 to 5 MiB, no other map programming,
reaches 71.87 % DQ utilization (``make test CFG=vision_main TEST=cam_mix SEED=3
PLUSARGS="+DV_MAP_RESET +DV_CAM_LAYOUT=0"``), against 34.8 % with the linear reset map of earlier
revisions (every frame in the same eight banks).

In ``dashcam_lite`` (32-byte granules, one rank, two bank groups, 2 GiB) these values do not fit
(address bit 5 is left unmapped and aliases): software programs the whole map before enabling
the ports, as the bring-up firmware does. Selects of DRAM address bits that a configuration does
not have are ignored.

Firmware bring-up order
-----------------------

The driver ``sw/elb_ddrc_drv.c`` follows this order (the only one supported):

1. Write the timing set (``T_*``, ``DFI_*``), the mode registers ``MR[r][n]`` of every populated rank,
   ``INIT_RESET_CYCLES``, ``INIT_CKE_CYCLES`` and ``INIT_CFG`` (``RANK_EN``, ``ECC_EN``), the address map,
   the port, QoS and scheduler registers, with CA parity (``DFI_CTRL.PARITY_EN``, PL in MR5 and
   ``T_PL``) the alert window ``ALERT_WINDOW``, and ``IRQ_ENABLE.TRAIN_DONE`` = 1 (the driver also
   enables the ``INIT`` and ``BIST`` fault interrupts). ``INIT_TIMEOUT`` is written only where its
   reset value (2^22 - 1 core cycles) does not suit; the driver keeps it.
2. Write ``INIT_CTRL.START`` = 1: the timing set is applied, then the power-up sequence runs
   (``doc/units/init.rst``): DFI initialization, RESET_n and CKE, MRS to MR3, MR6, MR5, MR4, MR2, MR1
   and MR0 of each rank, ZQCL, the ECC boot self-test (``BIST_CTRL.EN``), and the training steps
   of ``TRAIN_CTRL`` (unless ``INIT_CFG.SKIP_TRAINING``).
3. Wait for the interrupt and check ``IRQ_STATUS.TRAIN_DONE`` (and that ``FAULT_STATUS.INIT`` and
   ``FAULT_STATUS.BIST`` are 0: a failed self-test holds init done low); clear it.
4. Program the address firewall, where used (``elb_fw_region_set`` of the driver for each
   region, then the locks; "Address firewall" above), and write ``PORT_EN``.

A later change of timing: disable the ports, write the shadow registers, write
``TIMING_APPLY.REQ``, wait until ``TIMING_APPLY.PENDING`` = 0, enable the ports. While the apply is
pending the bank machines precharge every open bank without queued requests, under every page
policy (``doc/units/bank.rst``, "Idle-bank close"), so the channel reaches the quiesced state once
the queued requests have issued. What software does before a second ``INIT_CTRL.START``, also
after an uncorrectable stop (when the channel cannot quiesce), is stated in
``doc/units/init.rst``, "Second start"; the start itself applies the timing set and closes any
bank left open.

.. include:: registers_table.rst
