Register block (``rtl/regs/``)
==============================

The register block is the APB4 slave of Elbe-DDRC. It bridges each APB access from ``pclk`` into
the core-clock register file, holds every programmed value and drives them into the units as
``csr`` (``elb_pkg::elb_csr_t``), keeps the shadowed timing set and converts it into core cycles at
apply time, and collects status, interrupts and statistics counters. Fault
status, fault counters and the ``fault_ce`` / ``fault_ue`` outputs live in the safety monitor
(``doc/units/safety.rst``); the register block shows them from ``sts.safety``, drives the W1C
clear pulses and the interrupt enables into ``csr.safety``, and ORs the safety monitor's fault
interrupt into ``irq``. The register layout is in ``doc/registers.rst``.

.. contents::
   :local:

Modules
-------

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``elb_regs``
     - unit top: ``pclk`` reset synchronizer, APB4 slave state machine, the request/acknowledge crossing (``elb_sync_reqack``), the three core-side blocks
   * - ``elb_regs_file``
     - core side: address decode, RW storage, W1C and WO actions, read-back, the non-timing fields of ``csr``
   * - ``elb_regs_apply``
     - shadowed timing set: apply requests, the conversion engine, the commit, and the init start pulse
   * - ``elb_regs_status``
     - interrupt status and ``irq_o``, event counters

The constant tables (offsets, field positions, reset values, access masks) come from
``rtl/regs/elb_reg_pkg.sv``, generated from ``rtl/regs/elb_regmap.csv``; the RTL itself is hand
written and uses the tables through the register index constants ``ELB_REG_<NAME>_IDX``.

Interfaces
----------

As connected in ``rtl/top/elb_ddrc.sv``:

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - function
   * - ``pclk``, ``presetn``
     - in
     - APB clock and its asynchronous reset (synchronized inside)
   * - ``paddr`` .. ``pprot``
     - in
     - APB4 request (``paddr`` 12 bits, ``pwdata`` 32, ``pstrb`` 4)
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - APB4 response
   * - ``clk``, ``rst_n``
     - in
     - core clock and synchronized core reset
   * - ``test_mode_i``
     - in
     - scan: bypasses the ``pclk`` reset synchronizer
   * - ``csr_o``
     - out
     - every programmed value; ``csr_o.tm`` and ``csr_o.dfi`` are the committed timing set;
       ``csr_o.init.timeout_cycles`` is ``INIT_TIMEOUT.VALUE`` (not shadowed)
   * - ``init_start_o``
     - out
     - one-cycle pulse: start the power-up sequence (after the commit)
   * - ``init_busy_i``, ``init_done_i``, ``train_done_i``
     - in
     - init sequencer status (``STATUS``, ``IRQ_STATUS``)
   * - ``quiesced_i``
     - in
     - quiesced state of the power-state manager (``doc/units/power.rst``, "Quiesced state"): a
       requested apply commits only while it is high
   * - ``evt_i``
     - in
     - ``elb_pkg::elb_event_t`` one-cycle event and fault pulses
   * - ``irq_o``
     - out
     - interrupt (level, registered): the enabled interrupt status, or ``sts_i.safety.fault_irq``,
       ``sts_i.scrub.log.irq`` (ECC error log) or ``sts_i.qos.irq``

Clocks, resets and crossings
----------------------------

* ``pclk`` domain: only the APB state machine and the source side of ``elb_sync_reqack``.
  ``presetn`` is synchronized by ``elb_rst_sync`` (asynchronous assertion, synchronous release;
  ``test_mode_i`` passes it through).
* Crossing: ``elb_sync_reqack`` carries one request ``{addr[11:2], write, wdata, strb}`` to the core
  and one response ``{rdata, err}`` back, by a four-phase handshake with both payloads held stable
  while their level crosses. It is the only crossing of the unit; no other signal crosses.
* Reset: both resets are asserted together. If only ``presetn`` is asserted during an access, the
  access in flight is lost (the master sees the bridge reset); if only the core reset is asserted,
  the register file returns to its reset values and an access in flight may be answered with
  reset-time data or lost. Every control and status flop, every counter and the
  committed timing set are reset: nothing relies on an initial value.

APB bridge
----------

States ``IDLE`` -> ``WAIT`` -> ``DONE`` -> ``IDLE``:

* ``IDLE``: in the access phase (``psel`` and ``penable``) the bridge offers the request to the
  crossing (``src_valid`` = ``psel & penable``); the APB master holds the request stable while
  ``pready`` is low, so the valid/ready rule holds. On acceptance -> ``WAIT``.
* ``WAIT``: waits for the response pulse of the crossing -> ``DONE``.
* ``DONE``: ``pready`` = 1 for one cycle with ``prdata`` and ``pslverr`` from the held response.
  The next access starts with a setup phase, so it cannot be taken twice.

``pready`` is a decode of the state register. Latency of an access: request crossing 3 to 4
``core_clk`` edges, register file 2 ``core_clk`` cycles, response crossing 3 to 4 ``pclk`` edges, plus
the state machine: 8 ``pclk`` cycles per transfer, setup and ``pready`` cycles included, at the shipped
clocks (measured in the smoke test; one cycle more or less with the clock phases).
Throughput: one access at a time (register traffic is rare; no throughput target).

Register file (``elb_regs_file``)
---------------------------------

Two core-clock stages per access:

1. Decode (cycle after ``dst_valid``): the word address is compared with every entry of
   ``ELB_REG_OFFSET_TABLE`` (constant compares); the register index and a hit flag are registered.
2. Action and response: for a write that hits a writable register, the RW bits under the byte
   mask are written, the W1C bits under the byte mask are cleared (pulses to the status block), WO
   bits under the byte mask give one-cycle action pulses (``INIT_CTRL.START``,
   ``TIMING_APPLY.REQ``, ``CNT_CTRL.CLEAR``), and a write to a shadowed register pulses
   ``shadow_wr`` to the apply engine. A read returns the RW storage of the register under its RW
   mask, ORed with the hardware value of its RO and W1C fields. The response (data, error) is
   registered and answers the crossing.

Error rule (``pslverr``): no hit, or a write to a register whose write mask (RW, W1C and WO bits)
is empty. Such an access changes nothing; a read that misses returns 0.

Storage: one 32-bit word per register index, but only the RW bits are flops (the next value and
the reset value are masked with ``ELB_REG_RW_MASK_TABLE``, so the other bits are constants that
synthesis removes). ``csr_o`` is assembled from the storage with the field constants; a few fields
are conditioned on the way: ``csr.init.rank_en`` is masked to the configured ranks,
``csr.maint.ref_postpone`` and ``ref_pullin`` are limited to 8.

Address firewall registers (``FW_BASE``, ``FW_LIMIT``, ``FW_ATTR``, ``FW_CTRL``; doc/registers.rst,
"Address firewall"):

* Storage: the generic RW storage, except that ``FW_BASE[0]``, ``FW_LIMIT[0]`` and the three
  registers of every region at or above ``CFG.fw_regions`` have no flops (their RW mask is taken as
  0 in the file: they read 0 and a write changes nothing, without ``pslverr``). So the table has
  ``CFG.fw_regions`` x 75 - 56 flops of base, limit and attributes (1,144 in ``vision_main``, 544 in
  ``dashcam_lite``), and 2 in ``FW_CTRL``.
* Locks: a write to a region register is performed only when neither ``FW_CTRL.LOCK`` nor the
  region's ``FW_ATTR.LOCK`` is set; a write to ``FW_CTRL`` only when ``FW_CTRL.LOCK`` is not set.
  The lock bits are read from the storage in the action stage, so the write that sets a lock is
  performed and every later one is refused. A refused write answers without error and pulses
  ``fw_o.lock_ign`` (one cycle), which the firewall log counts in ``FW_LOCK_CNT``. A read is
  never refused.
* ``fw_o`` (``elb_pkg::elb_fw_cfg_t``, an output of ``elb_regs`` beside ``csr_o``, read only by the
  ports, the firewall log and the safety monitor) carries the table as stored (no conditioning
  beyond the absent registers reading 0), ``fault_ue``, the log clear pulse (``FW_LOG_STATUS.VALID``
  written with 1) and ``lock_ign``; the table is not shadowed, so a write reaches the ports'
  compares in the cycle after the action stage.
* Read-back of ``FW_CTRL.REGIONS`` is ``CFG.fw_regions``; ``FAULT_CLASS`` bit 12 is
  ``FW_CTRL.FAULT_UE``; the log registers (``FW_LOG_STATUS``, ``FW_CNT``, ``FW_LOCK_CNT``,
  ``FW_FIRST_*``, ``FW_LAST_*``) show ``sts.fw`` from the firewall log ``elb_port_fw_log``
  (``doc/units/port.rst``, "Violation log and fault").

Apply engine (``elb_regs_apply``)
---------------------------------

Holds the staging set (34 values of 16 bits) and the committed ``csr.tm`` and ``csr.dfi``.

States:

.. list-table::
   :header-rows: 1

   * - state
     - behaviour
   * - ``IDLE``
     - nothing pending. An apply request or an init request -> ``CONV`` from job 0
   * - ``CONV``
     - runs the jobs (below); ``shadow_wr`` restarts at job 0; after the last job -> ``WAIT``
   * - ``WAIT``
     - ``shadow_wr`` -> ``CONV`` from job 0; commit when ``force`` or the registered quiesce condition is true -> ``IDLE``

Flags: ``force`` (set by an init request and at reset: commit without waiting for quiesce),
``init`` (pulse ``init_start_o`` after the commit), ``sw`` (a software request: pulse
``apply_done`` to the interrupt status). Out of reset the engine is in ``CONV`` with ``force`` set, so
the reset values are converted and committed within 171 cycles; until then ``csr.tm`` holds
its reset value, all ones (the longest distances). An init request while the init sequencer is busy
or while another init request is pending is ignored.

Conversion job: one per staging value, ``rl`` and ``wl`` first (so the later jobs can use them as
terms), then the 32 ``csr.tm`` fields. Each job is a constant table entry (a function of ``CFG``):
up to three terms (a shadow register, staged ``rl`` or ``wl``, or none), each added or subtracted,
a constant ``k`` = (4 when the sum includes BL/2) + (``R - 1`` for a rounded-up conversion) - ``d``
(the phase distance of the pair), whether the value is converted (shift right by ``log2(R)``) and its
width. The job runs over five cycles: fetch ``t0``; ``acc = k +/- t0`` and fetch ``t1``;
``acc += +/- t1`` and fetch ``t2``; ``acc += +/- t2``; then ``v = acc >>> log2(R)`` (arithmetic),
limited to ``[1, max]``, written to the staging set. The accumulator is 20 bits signed; each cycle has
either one term multiplexer into a register or one 20-bit adder, well within the core clock. 34 jobs
take 170 cycles. The derivations are in ``doc/registers.rst``.

Commit: in one cycle every ``csr.tm`` field takes its staging value, ``csr.dfi.rl`` / ``wl`` theirs,
and ``csr.dfi`` ``wrlat``, ``wrdata``, ``rddata_en``, ``rdlat_max``, ``parity_en`` and the ODT fields their shadow
registers (stable since the conversion started, because any write would have restarted it). The
units therefore never see a mixture of two timing sets. ``init_start_o`` pulses in the cycle after
the commit, when ``csr.tm`` already holds the new values.

Hazards:

* A shadow write during ``CONV`` or ``WAIT`` restarts the conversion; a continuous stream of shadow
  writes delays the commit until it stops (software writes the set, then requests the apply).
* A requested apply waits while the channel is busy (no timeout): software stops traffic first.
  ``TIMING_APPLY.PENDING`` shows it waiting.

Status block (``elb_regs_status``)
----------------------------------

* ``evt_i`` is registered first (one stage; the event sources are spread over the die).
* Output, registered: ``irq_o = sts_i.safety.fault_irq | sts_i.scrub.log.irq | sts_i.qos.irq |
  sts_i.rhm.irq | |(irq_sts & enable)`` (``sts_i.rhm.irq``: the activation-counting alarm,
  ``doc/units/rhm.rst``). A fault source
  bit in cycle ``t`` reaches the safety monitor's fault interrupt at ``t + 3`` and ``irq_o`` at
  ``t + 4``: fixed, within the architecture's 8-cycle bound (fault status, counters and
  ``fault_ce`` / ``fault_ue``: ``doc/units/safety.rst``, "Fault reporting").
* Interrupt status: ``INIT_DONE`` / ``TRAIN_DONE`` on the rising edges of ``init_done_i`` /
  ``train_done_i``, ``APPLY_DONE`` from the apply engine; W1C with set priority.
* Counters: per port read and write granules, row hit, row miss, wrapping; ``CFG.cnt_w`` bits (at most 32), read zero-extended; ports at or above ``CFG.num_ports``
  have no counter and read 0. ``CNT_CTRL.CLEAR`` zeroes all of them.
* ECC error log: kept in the ECC unit (``elb_ecc_log``, ``doc/units/ecc.rst``, "Error log"); the
  register file shows it from ``sts.scrub.log`` (``ECC_LOG_*``, ``ECC_LAST_*``, ``ECC_CNT``,
  ``ECC_IRQ_STATUS``) and drives its W1C and clear pulses into ``csr.scrub``, like the scrubber's
  registers (``sts.scrub.walk``); the log's interrupt level ``sts.scrub.log.irq`` joins ``irq_o``
  beside the safety monitor's.

Statistics counters (``elb_regs_cnt``)
--------------------------------------

Live counters count events of ``evt_i`` from the cycle after they occur; software never reads
them directly. ``STAT_CTRL.SNAP`` copies every live counter and every saturation flag into its
snapshot register in one core cycle, so a set of snapshot registers read afterwards is consistent
(one instant, one interval). With ``STAT_CTRL.CLEAR_ON_SNAP`` set, the same cycle zeroes the live
counters and flags: an event of that cycle counts in the next interval, none is lost or counted
twice. A write that sets ``SNAP`` uses the ``CLEAR_ON_SNAP`` value it writes (when its byte is
strobed), so one write of ``0x101`` takes an interval. ``CNT_CTRL.CLEAR`` zeroes live counters, flags and snapshots. Each counter is ``CFG.cnt_w``
bits and saturates at its maximum; a counter that would pass its maximum sets the sticky
saturation flag of its group (``STAT_SAT``), cleared with the counters. Ports at or above
``CFG.num_ports`` and ranks at or above ``CFG.num_ranks`` have no counters and read 0.

Definitions, each with the point where it is observed (all in ``core_clk``):

.. list-table::
   :header-rows: 1

   * - counter
     - counts
   * - ``STAT_RD_GRAN[p]``, ``STAT_RD_BYTES[p]``
     - read granules of port ``p`` handed to the port arbiter (the ``rd_req`` handshake), and the
       AXI bytes they carry: beats of the burst in the granule times ``2^ARSIZE``, counted in
       full for every granule (a FIXED granule carries up to ``min(256, GB)`` beats of the bus
       width: 2048 bytes in ``vision_main``). Decode-error granules are not counted (they reach
       no arbiter).
   * - ``STAT_WR_GRAN[p]``, ``STAT_WR_BYTES[p]``
     - likewise for write granules (the ``wr_req`` handshake; beats times ``2^AWSIZE``, strobes not
       looked at). Dropped granules (decode error, failed or unsupported exclusive write) are not
       counted.
   * - ``STAT_ROW_HIT[p]``, ``STAT_RANK_HIT[r]``
     - column commands (RD, RDA, WR, WRA) of port ``p`` / to rank ``r`` with no ACT to their bank
       since the bank's previous column command.
   * - ``STAT_ROW_MISS[p]``, ``STAT_RANK_MISS[r]``
     - column commands preceded, since the bank's previous column command, by an ACT and by no
       single-bank PRE: the bank was closed by an auto-precharge, a precharge-all (refresh,
       power-down, self-refresh, maintenance) or had not been opened.
   * - ``STAT_ROW_CONFLICT[p]``, ``STAT_RANK_CONFLICT[r]``
     - column commands preceded, since the bank's previous column command, by an ACT and by a
       single-bank PRE: another row was open and was closed by the bank machine. An early
       precharge of the adaptive page policy counts here too; the command stream does not tell
       its cause.
   * - ``STAT_LAT_BIN[p][b]``
     - read bursts of port ``p`` whose latency ``L`` (core cycles) falls in bucket ``b``: bucket 0
       holds ``L < EDGE[0]``, bucket ``b`` holds ``EDGE[b-1] <= L < EDGE[b]``, bucket 7 holds
       ``L >= EDGE[6]`` (``STAT_LAT_EDGE``). The bucket is the number of edges at or below ``L``,
       so edges that do not rise leave a bucket empty. ``L`` runs from the cycle in which the AR
       burst arrives in ``core_clk`` (its entry becomes visible at the read side of the AR async
       FIFO, which counts the arrivals) to the cycle in which the return buffer first offers the
       burst's first granule to the port (the cycle of its first R FIFO write, unless the R FIFO
       is full); waits in the AR FIFO, the splitter and for return-buffer space are counted.
       Not counted: the AR crossing (one aclk edge and 2 to 3 core edges after the AR
       handshake), a wait for room in the R FIFO, the R beats ahead of the burst in the R FIFO
       (at most 16 beats, one per aclk with RREADY high) and the R crossing (2 to 3 aclk edges
       before RVALID). So with
       RREADY always high the AXI latency ``A`` (AR handshake to first R handshake) obeys
       ``L < A <= L + 21`` core cycles (3 core cycles and 20 aclk cycles at 500 MHz, rounded
       up).
       ``L`` is taken modulo ``2^16``: a read outstanding for 65,536 core cycles or more (only
       possible with ``RD_TIMEOUT`` off) lands in the bucket of the remainder. A burst whose first
       granule is a decode error gives no sample.
   * - ``STAT_GRP_CAP``
     - ``evt.grp_cap_hit`` pulses: a bank's grouping run reached ``SCHED_GROUP.CAP``.

The refresh and power counts are kept and shown by those units.

Pipeline and area: the event fields are registered (input stage); each counter adds its
increment in the next cycle. The row classification keeps two bits per bank (ACT seen, single-bank
PRE seen since the last column command), set by the row command and read and cleared by the
column command; a column command and a row command to the same bank in one cycle cannot occur
(a row command waits for the column command's timing). The latency keeps, per port, a queue of
AR arrival times (16 entries: the AR FIFO's 8 plus the splitter, map and issue stages; up to 3
arrivals a cycle, one removal per first granule; a port flush after ``aresetn`` empties it, and a
first granule that finds it empty gives no sample) and one 16-bit start time and
a first-granule flag per return-buffer entry, written when a burst's first granule reserves the
entry; a 16-bit free-running cycle counter gives the times. The bucket
compare (seven 16-bit compares) and the count of the edges at or below ``L`` take one registered
stage each. Counters: 7 per port, 8 buckets per port, 3 per rank and one, each with its snapshot.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - case
     - behaviour
   * - APB offset not in the map
     - ``pslverr``, no effect, read data 0
   * - write to a register with only RO fields
     - ``pslverr``, no effect
   * - write with some strobes 0
     - only the strobed bytes act
   * - ``INIT_CTRL.START`` while the sequencer is busy
     - ignored
   * - ``TIMING_APPLY.REQ`` while an apply is pending
     - merged into the pending apply
   * - shadow write while an apply is pending
     - conversion restarts, commit later
   * - apply requested while traffic runs
     - waits for the quiesced channel
   * - event pulse in the cycle its status is cleared
     - status stays set
   * - statistics counter at its maximum
     - stays at the maximum, sets its group's ``STAT_SAT`` flag (cleared with the counters)
   * - ``STAT_CTRL.SNAP`` and ``CNT_CTRL.CLEAR`` in one cycle
     - cannot happen (one APB access at a time); the clear would win

Assertions (end of each module)
-------------------------------

* APB: ``psel & penable`` held until ``pready``; ``paddr``, ``pwrite``, ``pwdata``, ``pstrb`` stable
  during a transfer; ``pready`` is a one-cycle pulse.
* Register file: at most one access in service; a response follows every request.
* Apply engine: ``init_start_o`` and ``apply_done`` are one-cycle pulses; the job counter stays in
  range; a commit happens only when forced or quiesced.
* Status block: the safety monitor's fault interrupt reaches ``irq_o`` one cycle later.
* Statistics counters: a saturated counter holds until cleared; no row command and column
  command to one bank in one cycle; the AR start queue never overflows.
