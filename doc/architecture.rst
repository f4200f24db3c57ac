Elbe-DDRC architecture
======================

Elbe-DDRC is a six-port AXI4 memory controller for one 64-bit DDR4 channel with sideband SECDED
ECC (72 bits on DQ), two ranks of sixteen banks in four bank groups, a two-level scheduler over 96
queued requests (64 reads, 32 writes) and a DFI 1:4 PHY interface: 25.6 GB/s peak at a 400 MHz core
clock. This document is the block-level specification. Each unit's microarchitecture is in
``doc/units/``; the register map is in ``doc/registers.rst``; integration is in
``doc/integration.rst``; the test plan is in ``doc/testplan.rst``.

.. contents::
   :local:

Configurations
--------------

All parameters come from one configuration struct, ``elb_pkg::elb_cfg_t``; the two shipped
configurations are constants of that type.

=============================  =====================================  ===================================
item                           ``vision_main``                        ``dashcam_lite``
=============================  =====================================  ===================================
DRAM                           DDR4-3200, x8, 2 ranks, 4 BG x 4 BA    DDR4-1600, x16, 1 rank, 2 BG x 4 BA
row / column bits              16 / 10                                16 / 10
DQ                             64 data + 8 check                      32 data + 8 check
DFI ratio, core clock          1:4 at 400 MHz (tCK 0.625 ns)          1:2 at 400 MHz (tCK 1.25 ns)
row / column command phase     0 / 2                                  0 / 1
granule (one BL8 burst)        64 B, 8 beats of 72 bits               32 B, 8 beats of 40 bits
DFI data per core cycle        one whole burst                        half a burst
peak                           25.6 GB/s                              6.4 GB/s
AXI ports                      6 x 256-bit, 8-bit ID, 34-bit addr     2 x 64-bit, 2-bit ID, 32-bit addr
read / write pool              64 / 32                                8 / 8
return buffer per port         32 granules                            8 granules
=============================  =====================================  ===================================

The request granule everywhere inside the controller is one BL8 column access of
``gran_bytes = dq_data_w`` bytes (64 B or 32 B). The port front end splits AXI bursts at granule
boundaries.

Port bound
~~~~~~~~~~

A 256-bit AXI port at 500 MHz carries at most 16 GB/s, 62.5 % of the DQ peak of ``vision_main``.
The requirement "one port streaming sequential 256-byte reads: at least 90 % of DFI read-data
slots used" is above what one such port can sink. The target stands as written: the streaming test
measures and prints it against 90 %, it is a known miss with this reason, and the same test prints
the figure with two ports streaming, which shows what the scheduler sustains. No design choice
rests on the assumption that one port meets it.

Units
-----

::

   aclk[p]             |                         core_clk (400 MHz)                                 | DFI
   AXI4 p --> elb_port[p] --req--> elb_port_arb --> elb_txn_sched --> elb_bank_ctrl --> elb_cmd_sched --> elb_dfi_if <--> PHY
              async FIFOs,         QoS classes,     64 rd + 32 wr    32 bank           1 row + 1 col      phases, parity,
              split, addr map,     WRR, reserve     pools, hit CAM   machines          per cycle          wrdata, rddata align
              excl monitor,
              wslot, ROB reserve <--- elb_dbuf (write data SRAM, return buffers) <--- elb_ecc (encode / decode) <---
   pclk: APB4 --> elb_regs (APB bridge; register file, shadow/apply, nCK conversion, counters in core_clk)
   maintenance sources into elb_cmd_sched: elb_init (MRS, ZQCL), elb_refresh, elb_power, elb_safety

======================  ==========================================================================
unit (``rtl/`` folder)  owns
======================  ==========================================================================
``port``                AXI4 slave per port: AW/W/AR async FIFOs into core_clk and B/R back; INCR,
                        WRAP, FIXED, narrow transfers; split at granule boundaries; address map
                        (``elb_addr_map`` of ``arb``, one per port, last stage of the front end);
                        write-slot request, return-buffer reservation; exclusive monitor; SLVERR
``arb``                 address mapper; port arbiter with QoS classes, WRR and the high-priority
                        read reserve (regulators and interference monitor: later)
``txn``                 transaction scheduler: read and write pools, per-bank queues, row-hit bits,
                        FR-FCFS pick, promotion, write drain, RAW forwarding, WAR/WAW ordering, snoop
``bank``                bank machines: open row, per-bank timers, page policy
``cmd``                 command scheduler: two-stage pick of one row and one column command per
                        cycle, rank and bank-group constraints, maintenance arbitration and timing
``dfi``                 DFI command encoding into phases, CA parity, write-data path, rddata_en,
                        read-data aligner, in-flight read FIFO
``dbuf``                write data SRAM with slot allocator and quotas; per-port return buffers
``ecc``                 SECDED encode and decode per beat with address folding, read-modify-write
                        merge, write-back of corrected data
``refresh``             per-rank refresh, ZQCS, DFI update windows (later)
``power``               power-down, self-refresh, DFI low power, Q-channel quiesce, quiesced state
``init``                DDR4 power-up, MR programming from registers, ZQCL; training (later)
``rhm``                 activation counting against row hammer: per-bank aggressor tables of the
                        issued ACTs, victim refresh requests to the bank machines, extra REF
                        requests to the refresh unit (``doc/units/rhm.rst``)
``safety``              CA parity replay (replay buffer, alert sequencer, command mux in front of
                        the DFI interface), DFI watchdogs, RAM parity collection, error injection,
                        fault status, counters and outputs (the ECC boot self-test is in ``ecc``,
                        run by ``init``)
``regs``                APB4 bridge, register file, shadowed timing with nCK conversion, counters
``common``              synchronizers, FIFOs, arbiters, age matrix, RAM and clock-gate wrappers
``top``                 ``elb_ddrc``: connects units by name
======================  ==========================================================================

Interfaces
----------

Every unit boundary is a valid/ready handshake (a transfer happens in a cycle where both are high;
valid does not wait for ready, and once high stays high with a stable payload until the transfer),
a one-cycle event pulse, or a fixed-latency pipeline with a stated depth. Struct types are declared
by ``ELB_TYPEDEFS`` in ``rtl/pkg/elb_typedefs.svh``; the top passes them as type parameters.
``NB`` is the number of banks (flat bank ``b = (rank * num_bg + bg) * 4 + ba``), ``NP`` the ports,
``NR`` the ranks.

Requests into the pools
~~~~~~~~~~~~~~~~~~~~~~~

``elb_req_t`` (port front end -> arbiter -> pools): ``port``; AXI ``id``; AxQOS ``qos``; ``cls``
(set by the arbiter from the QoS map; the port leaves it ``LOW``); ``addr``, the granule's DRAM
address (``elb_dram_addr_t``: rank, bg, ba, row, granule column ``col`` = DRAM column bits [9:3]);
``buf_idx`` (write: the write data slot; read: the return-buffer index of the port); ``full``
(write: every strobe of the granule is set).

* A write request is offered only when its data is complete in its slot (the ``wd`` transfer of
  the slot has happened). Its transfer into the pool (``wr_req_valid_o & wr_req_ready_i``) is the
  moment the granule is "in the write pool" for B posting and ordering.
* A read request is offered only with its return-buffer index reserved.
* The arbiter transfers up to one read and one write per cycle; ``ins_*_ready_i`` of the pools does
  not depend on ``ins_*_valid_o`` (no combinational path back). ``rd_free_o`` is the number of free
  read entries, registered; the arbiter grants a normal or low read only while
  ``rd_free > csr.port.rd_hp_reserve``.
* Decode errors are handled inside the port (no request leaves it).

Pools to bank machines
~~~~~~~~~~~~~~~~~~~~~~

``cand_valid_o[b]`` / ``cand_o[b]`` (``elb_sched_req_t``) is bank ``b``'s selected request, a
registered output of the transaction scheduler: ``write``, ``hp`` (high-priority read), ``more_hits``
(another queued request of this bank hits the same row), ``port``, ``buf_idx``, ``entry`` (pool
index, read pool when ``write`` = 0), ``ts`` (insertion time stamp, ``ts_w`` bits, compared
wrap-safe), ``addr``. ``bank_hit_o[b]``: some queued request of bank ``b`` hits its open row.
The bank machines provide ``bank_open_o[b]`` and ``bank_row_o[b]`` (state after the last issued
command), from which an inserted entry learns its row-hit bit.

* The candidate is level information, not a handshake: it may change any cycle (a newer
  high-priority read, promotion). The bank machine acts on what it sees.
* Retirement: a request leaves its pool when its column command is issued (``col_issue_i``). In the
  cycle ``col_issue_i`` shows it, ``cand_valid_o`` of that bank must already be low or show another
  entry (masking by comparison with ``col_issue_i``), and the next candidate of the bank is
  presented at the latest in the following cycle. With tCCD_L of at least two core cycles this
  keeps a bank with queued row hits supplied at its full column rate.

Bank machines to command scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each bank machine requests the command that its own timers (tRCD, tRP, tRAS, tRC, tRTP, write
recovery) allow for a grant in the next cycle, in index form (next subsection). The command
scheduler picks in two stages and answers with registered index-form grants one cycle after its
pick; the bank machine applies a grant to its state in the cycle it sees it
(``doc/units/bank.rst``, ``doc/units/cmd.rst``).

Scheduler datapath in index form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This is the interface between the transaction scheduler, the bank machines and the command
scheduler that replaces the payload-carrying candidates of the two subsections above. No structure
between them scales as entries x banks x payload width: a candidate is an entry index and a few
bits, and the full entry is read from its pool by index only for the granted commands. Area
limit: the transaction scheduler at ``vision_main`` is at most 200,000 cells.

* ``cand_valid_o[b]`` / ``cand_o[b]`` (``elb_cand_t``: ``write``, ``hp``, ``top``, ``row_hit``,
  ``more_hits``, ``grp``, ``ts``, ``entry``), registered in the transaction scheduler. ``row_hit``
  is the entry's event-maintained row-hit bit; ``hp`` covers high-priority, promoted and regulated
  (``ELB_CLS_REG``) reads and urgent writes; ``top`` only the reads of class HIGH or REG at
  insertion. ``bank_hit_o[b]`` as before.
* ``bank_req_valid_o[b]`` / ``bank_req_o[b]`` (``elb_bank_req_t``: ``cmd`` in ACT, PRE, RD, RDA,
  WR, WRA, ``write``, ``hp``, ``ts``, ``entry``): the bank machines' request registers, stage 1 of
  the command scheduler, each legal by the bank's own timers for a grant in the cycle it shows.
  Beside them the command scheduler registers the pairwise order of the requests' keys (candidate
  or policy precharge, victim refresh, ``top``, ``hp``, ``ts``), which the bank machines select from the candidate registers
  (``key_*_o``); stage 2 applies the command type to equal keys, masks with the global constraints
  and takes one row and one column command, one-hot. Stage 2 sees only registers, the timing
  counters and the maintenance requests. In the cycle a bank sees its own column grant its
  candidate may still show the granted entry: it ignores it and requests from the transaction
  scheduler's next candidate (``doc/units/bank.rst``, "Candidate rule").
* ``row_gnt_o`` / ``col_gnt_o`` (``elb_gnt_t``: ``valid``, ``cmd``, ``write``, flat ``bank``,
  ``entry``), registered in the command scheduler in the cycle after the stage-2 pick. They update
  the bank machines and the rank timing, retire the entry (column) and drive the two pool reads.
* Pool read ports of the transaction scheduler: the entry named by ``row_gnt_o`` and by
  ``col_gnt_o`` is read combinationally (one N:1 select each) as ``elb_sched_req_t`` (address,
  port, ``buf_idx``, ...) and registered by the command scheduler into ``row_issue_o`` (the row of
  an ACT) and ``col_issue_o``, one cycle after the index-form grant. Maintenance commands take the
  same two register stages, so every consumer of ``row_issue_o`` / ``col_issue_o`` (DFI interface,
  register events, safety replay buffer) sees one consistent command stream.
* Rate: a bank with queued row hits is offered a column command in every cycle that tCCD allows;
  in the cycle ``col_gnt_o`` shows entry ``E`` of bank ``b``, ``cand_o[b]`` already shows the bank's
  next entry (the per-bank pick keeps the next-best entry ready), and stage 2 never grants a bank
  twice from one stale stage-1 request.
* Further scheduler signals: ``drain_o`` (a write drain run is in progress, for the refresh unit),
  ``rank_pend_o[r]`` (queued requests for rank ``r``, for the power-state manager) and
  ``drain_req_i`` of the transaction scheduler; ``close_req_i`` of the bank machines (precharge
  open banks whose queues are empty, for a timing apply or quiesce, under every page policy);
  ``act_block_i[r]`` of the command scheduler (no new ACT to rank ``r``, for a pending refresh),
  beside ``maint_stop_i`` (no ACT and no column command).

Issued commands
~~~~~~~~~~~~~~~

``row_issue_o`` (``elb_row_issue_t``) and ``col_issue_o`` (``elb_col_issue_t``) are registered
outputs of the command scheduler, valid for one cycle, one cycle after the grant: the commands that
go to DRAM. ``row_issue``: ``cmd``, ``maint`` (from a maintenance port), ``cs`` (ranks addressed,
several for all-rank commands), flat ``bank``, ``bg``, ``ba``, ``a`` (the DDR4 address bus A17..A0:
row for ACT, MR value for MRS, A10 = 1 for PREA and ZQCL). ``col_issue``: ``cmd`` and the request
``req``. Consumers: the DFI interface (drives them), the transaction scheduler (retirement, row-hit
bits: an ACT compares its row with the entries of its bank, a PRE or PREA clears them), the bank
machines (PREA, REF and the like from maintenance ports), the register block (events).

Maintenance ports
~~~~~~~~~~~~~~~~~

``maint_valid_i[s]`` / ``maint_i[s]`` (``elb_maint_req_t``: ``cmd``, ``cs``, ``bg``, ``ba``, ``a``) /
``maint_ready_o[s]`` for sources ``s`` in ``elb_maint_src_e`` (safety, init, refresh, power; fixed
priority, index 0 highest). A maintenance command uses the row slot; ``maint_ready_o[s]`` is high
in the cycle it is granted (it issues the next cycle on ``row_issue_o`` with ``maint`` = 1).
``maint_stop_i[s][r]`` stops new ACT and column commands of bank machines to rank ``r`` (for all
sources ORed); commands already granted complete. The command scheduler enforces the timing after
maintenance commands per rank: tMRD and tMOD after MRS, tRFC after REF, tZQinit/tZQoper after ZQCL,
tZQCS after ZQCS, tXS/tXSDLL after SRX, tXP after PDX, and the bank constraints of PREA (tRP, and
tRAS/tRTP/write recovery of open banks before a PREA is granted).

Write data
~~~~~~~~~~

* Slot allocation: ``wslot_req_o[p]`` (level) asks ``elb_dbuf`` for a write data slot;
  ``wslot_gnt_o[p]`` pulses with ``wslot_idx_o[p]`` when one is given (at most one port per cycle,
  round robin, only while the port holds fewer than ``csr.port.wr_quota[p]`` slots). A slot is
  freed by the DFI write path after its data is read (``wrd_req.free``), or by the port with
  ``wslot_free_valid_o[p]`` / ``wslot_free_idx_o[p]`` when the granule will not be written
  (decode error, failed exclusive write).
* ``wd_valid_o[p]`` / ``wd_o[p]`` (``elb_wd_t``: ``slot``, ``poison``, ``strb``, ``data``) /
  ``wd_ready_i[p]``: one granule write into the SRAM per cycle across all ports.
* ``wrd_req_valid_o`` / ``wrd_req_o`` (``elb_wrd_req_t``: ``slot``, ``free``, ``addr``) from the DFI
  write path; ``wrd_valid_o`` / ``wrd_o`` (``elb_wrd_t``) exactly ``ELB_WRD_LAT`` cycles later, then
  the encoder's ``enc_valid_o`` / ``enc_o`` (``elb_wrd_coded_t``) ``ELB_ENC_LAT`` cycles after that.
  No backpressure: the DFI write path issues the request early enough for its wrdata phase.

Read data
~~~~~~~~~

* Return-buffer reservation: ``rob_alloc_valid_o[p]`` / ``rob_alloc_id_o[p]`` /
  ``rob_alloc_ready_i[p]`` / ``rob_alloc_idx_i[p]``: a valid/ready handshake; the index is valid with
  ready. Granules of one ID are delivered in allocation order.
* ``dec_valid_o`` / ``dec_o`` (``elb_rd_raw_t``: destination ``port`` and ``buf_idx``, ``addr`` for
  the ECC address folding, the raw burst) from the DFI read path, in read issue order, no
  backpressure; ``fill_valid`` / ``fill`` (``elb_rd_fill_t``) ``ELB_DEC_LAT`` cycles later into the
  return buffers.
* ``rob_out_valid_o[p]`` / ``rob_out_o[p]`` (``elb_rob_out_t``: ``idx``, ``err``, ``data``) /
  ``rob_out_ready_i[p]``: granules leave in per-ID order; the entry is freed by the transfer.
  ``err`` is set for uncorrectable or poisoned data, a parity error in the buffer, or a read that
  timed out (its late data is then dropped when it arrives).
* Forwarding: ``fwd_valid_o`` / ``fwd_o`` (``elb_fwd_req_t``: write ``slot``, ``port``,
  ``buf_idx``) / ``fwd_ready_i``: the data buffers copy the slot's data into the return buffer
  entry; the read entry retires from the pool at the transfer.

Exclusive snoop
~~~~~~~~~~~~~~~

``snoop_valid_o`` / ``snoop_addr_o``: a one-cycle pulse per write inserted into the write pool,
with its granule address; every port's exclusive monitor clears matching reservations.

Register block outputs
~~~~~~~~~~~~~~~~~~~~~~

``csr`` (``elb_pkg::elb_csr_t``) carries every programmed value. Its timing fields ``csr.tm`` are the
applied, shadowed command-to-command distances in core cycles (``doc/registers.rst`` gives each
derivation); all other fields follow their register directly.

Clocks, resets, crossings
-------------------------

Clock domains: one ``aclk`` per port (500 MHz nominal, asynchronous to each other and to
``core_clk``), ``core_clk`` (400 MHz, also the DFI clock) and ``pclk`` (100 MHz). Each domain has an
active-low reset, asserted asynchronously and released synchronously through ``elb_rst_sync``.
Every crossing goes through a common cell: Gray-pointer async FIFOs for the five AXI channels of a
port; a request/acknowledge handshake for each APB access; pulse synchronizers for single events.
Fault outputs, interrupts, the quiesce interface and DFI are in ``core_clk``. ``test_mode`` forces
clock gates open and bypasses reset synchronizers for scan.

Data flow
---------

Read
~~~~

1. AR enters the port's AR async FIFO in ``aclk`` and leaves it in ``core_clk``.
2. The splitter walks the burst, one granule per core cycle, reserving a return-buffer entry for
   each granule before it leaves the front end; the address map translates the granule's system
   address into rank, bank group, bank, row and granule column, or flags a decode error (answered
   in the port, no DRAM access).
3. The port arbiter grants up to one read per cycle into the read pool (class, reserve, WRR).
4. The transaction scheduler keeps the entry in its bank's queue and selects, per bank, the next
   request; the bank machine turns it into ACT, PRE or a column command when its timers allow; the
   command scheduler picks one row and one column command per cycle against the rank and
   bank-group constraints.
5. The DFI interface drives the command on its phase, raises ``dfi_rddata_en`` at the programmed
   latency, realigns the returning burst and gives it its destination from the in-flight FIFO.
6. The ECC decoder corrects or flags the burst; the granule enters its port's return buffer; the
   buffer releases granules in per-ID order to the port, which rebuilds the AXI beats and sends
   them through the R async FIFO.

Write
~~~~~

1. AW enters the AW async FIFO; the splitter takes a write-data slot per granule (within the
   port's quota) before it consumes the granule's W beats.
2. W beats are packed into the granule and written into the write data SRAM (one granule per
   cycle for all ports); then the granule is offered to the arbiter and enters the write pool. B
   is posted when every granule of the burst is in the pool.
3. The write is scheduled like a read; when its column command issues, the DFI write path reads
   the slot, the ECC encoder adds the check bits and the data leaves on ``dfi_wrdata`` at the
   programmed latency; the slot is freed.

Rates
-----

=========================================  ===================================================
path                                       rate (``vision_main``)
=========================================  ===================================================
AXI W, R per port                          one beat per ``aclk`` without bubbles
splitter                                   one granule request per core cycle per port
arbiter into the pools                     one read and one write granule per cycle
write SRAM                                 one granule write and one granule read per cycle
command scheduler                          one row and one column command per cycle
column commands to alternate bank groups   one per core cycle at tCCD_S, indefinitely
read data path, ECC                        one granule (8 beats) per cycle
=========================================  ===================================================

In ``dashcam_lite`` one burst occupies DQ for two core cycles, so the column rate is one per two
cycles; every other rate is the same.

Latency budget
--------------

Isolated read to an idle bank (target: first R beat within 16 core cycles beyond tRCD + CL,
measured from the AR handshake to the first R handshake, ``vision_main``). The budget is held by
fast paths (empty port, empty bank queue, idle bank) rather than by skipping stages: the
empty-bank fast path registers the ACT request in the cycle the candidate appears, and no stage
skips its register. Each unit specification states its stage depths; the test
``idle_read_latency`` measures the total. The rows are upper bounds per stage; the target binds on
the measured total.

=============================================================  ======  ==================
stage                                                          bound   unit
=============================================================  ======  ==================
AR async FIFO into core_clk                                    4 (a)   port
split and address map                                          1       port, arb
arbitration and pool insert                                    1       arb, txn
bank select, registered ACT request, pick and DFI output       3       txn, bank, cmd, dfi
register
PHY model, command path and read path together (default)       2       test bench
read-data align and two-stage ECC decode                       3       dfi, ecc
return buffer and R async FIFO to aclk                         4       dbuf, port
sum of the rows                                                18
=============================================================  ======  ==================

Measured totals: README, measured results (``idle_read_latency``). (a) The AR FIFO shows an entry
one ``aclk`` edge after its write (2.0 ns, 0.8 core cycle), then within 3 core cycles (Common
cells, ``elb_fifo_async``, "Latency", ``WR_STOP_ASYNC`` = 1): 3.8 core cycles, so a bound of 4.

In the third row the candidate is shown in the cycle after the pool insert (empty-bank fast path,
``doc/units/txn.rst``), the bank machine computes the ACT request and registers it in that cycle,
the command scheduler picks it in the next and registers the grant, and the issue register (the
DFI command output register) follows: 3 cycles from the candidate to the ACT on the DFI pins
(``doc/units/bank.rst``, ``doc/units/cmd.rst``). The column command follows the ACT after
``max(rcd, HIT_LAG + 1)`` core cycles, part of tRCD.

Display port at top QoS with five ports saturating: worst read latency within 250 core cycles,
one refresh excepted, measured from the AR handshake to the first R beat, whatever the traffic of
the other five ports (partial and narrow writes included). The reserved high-priority read
entries, high-priority-first selection in both scheduler levels, the bounded write drain and the
promotion timer serve this target. A read of class HIGH or REG at insertion has a pick level of
its own above promoted reads, reads holding a write, read-modify-write reads and urgent writes,
and its bank shows reads while it is eligible, in every drain phase; the command pick puts such
requests ahead of all others but victim refreshes and maintenance; at both levels a run guard
lets other requests go after a fixed run of such grants. The bound these rules give on that
wait, the traffic and settings for which they give none, and the settings they assume are in
``doc/units/txn.rst``, "Wait of a high-priority read": about 657 core cycles for a display with
four 256-byte bursts outstanding in ``vision_main``, above the target (the measured latencies:
README, measured results).

Ordering and consistency
------------------------

* The write and read pools are the point of serialization. Accesses to one granule address are
  performed in pool-insertion order: a read inserted after a write to its address gets the write's
  data (forwarded from the write SRAM when the youngest such write has all strobes set, otherwise
  held until that write's column command has issued); a write inserted after a read of its address
  is held until the read's column command has issued; same-address writes issue in order.
* A write is posted: B is returned once every granule of the AXI burst is in the write pool with
  its data. Every access inserted later sees it, so a read whose AR handshake follows the B
  handshake, on any port, returns the new data. Concurrent overlapping accesses on different ports
  have no defined order between them.
* AXI ordering: responses of one ID on one port leave in request order; different IDs may pass
  each other; B responses of one ID leave in order.
* Column commands to one bank issue in the order the bank machine receives them.

Errors and fault classes
------------------------

================================  =====  ====================================================
fault class (``elb_fault_e``)     class  source and response
================================  =====  ====================================================
``ECC_CE``                        CE     single-bit error corrected on a read; data returned
                                         corrected; the corrected granule is written back
                                         (``doc/units/ecc.rst``, "Write-back of corrected
                                         data")
``ECC_UE``                        UE     double-bit error, address-fold mismatch or poison;
                                         SLVERR on the granule's R beats; in the read of a
                                         read-modify-write the granule is written poisoned
                                         (its B was posted before)
``RAM_PARITY``                    UE     parity error on a write SRAM, return-buffer, replay
                                         buffer or AXI async FIFO word; the affected data marked
                                         (poison on write data, SLVERR on the read or B)
``RD_TIMEOUT``                    CE     a read not complete within ``rd_timeout``: SLVERR, its
                                         late data dropped
``WR_TIMEOUT``                    UE     a write older than ``wr_timeout`` in the pool (B was
                                         already posted)
``CA_PAR_CE`` / ``CA_PAR_UE``     CE/UE  CA parity error, replay succeeded / limit exceeded
                                         (safety unit; UE also for a lost read)
``DFI_TIMEOUT``                   UE     a DFI handshake (init, update, low power, read data)
                                         exceeded its bound (safety unit watchdogs, one per
                                         condition)
``REF_DEADLINE``                  UE     refresh deadline missed (refresh unit's report)
``BIST``                          UE     ECC boot self-test failed; init done stays low
``DECERR``                        CE     AXI access at or above the programmed capacity: SLVERR on
                                         every R beat or on B, no DRAM access
``INIT``                          UE     initialization failed: a maintenance grant or a
                                         training wait missing within ``INIT_TIMEOUT``, or
                                         a training fault (a late dfi_init_complete is
                                         ``DFI_TIMEOUT``)
================================  =====  ====================================================

Every fault class has a status bit, a counter, an interrupt enable and a class that drives
``fault_ce`` or ``fault_ue``, kept in the safety unit. From a detector's pulse to the fault outputs
the latency is fixed at 3 core cycles and to the interrupt at 4, within the bound of 8
(``doc/units/safety.rst``, "Fault reporting").

Next release
------------

The architecture keeps room for LPDDR4X with per-bank refresh (``mem_type`` in the configuration),
inline ECC (a reserved region in the mapper), write CRC with retry (on the replay mechanism),
per-region address firewalls (in the port before the split) and two-channel interleaving (a
channel select bit in the mapper). Activation counting against row hammer is built (``rhm``
above).
