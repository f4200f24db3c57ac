Test plan
=========

This plan maps every feature of the controller to the tests that exercise it and the cover points
that show it was exercised. The tests are written from the specification (``doc/architecture.rst``,
``doc/registers.rst``, ``doc/units/``) and the requirements; expected values come from the
testbench's reference model, never from the RTL. The status column says what runs today: a
feature whose unit is not built yet is listed as *planned*, with the test that will cover it.

.. contents::
   :local:

Environment
-----------

The top-level testbench (``dv/``) is module-based SystemVerilog on Verilator, with plain classes
(one class or test per file) in the package ``elb_dv_pkg``:

============================  ==================================================================
part                          function
============================  ==================================================================
``elb_tb_top``                clocks (core 400 MHz, ``aclk`` 500 MHz per port with a phase
                              offset per port, ``pclk`` 100 MHz), resets per domain, DUT, memory
                              model, masters, monitors; test selection (``+TEST``), seed
                              (``+SEED``), cycle watchdog (``+WATCHDOG``, core cycles: a hang
                              fails the test)
``elb_tb_axi_master``         pin-level AXI4 master per port; valid held until ready, W in AW
                              order, random READY on B and R, random valid gaps and idle cycles
``elb_axi_agent``             transaction side of a port: queues, outstanding depth per
                              direction, backpressure knobs, handshake reports
``elb_traffic_*``             traffic profiles: random (every burst type, length and size,
                              narrow, unaligned, random IDs and strobes, decode errors), raster
                              streams (ISP writes, display and DSP reads), 2D block reads with a
                              stride (encoder), CPU 64-byte random reads
``elb_tb_apb_master``,        APB4 master; firmware model with the required bring-up order
``elb_apb_agent``,            (timing and MR registers, init start, training-done interrupt,
``elb_fw``                    port enable), full training or fast boot (section "Bring-up
                              paths"); MR values computed from the timing set in the DDR4
                              layout by ``elb_mr_calc``
``elb_ref_model``             memory image per granule as write records; ordering, exclusive,
                              decode-error, ECC and partial-write semantics (below)
``elb_ref_secded``            the testbench's own SECDED code from the ECC unit's code
                              definition (data and fold columns, poison pattern): tests decode
                              the stored code words of a granule (``env.stored_class``) and
                              plant bit errors in one clock (``env.xor_gran``)
``elb_scoreboard``            checks every R beat (RID, RLAST, RRESP, the data of every active
                              byte lane) and every B (BID, BRESP), AXI order per ID
``elb_perf_mon``              DQ utilization, DFI read-slot use, per-port bandwidth, row-hit
                              rate, read latency percentiles (50, 90, 99, max) in core cycles,
                              each printed with the make target that measured it
``elb_cov_axi``,              covergroups (plain crosses): AXI requests and responses; DRAM
``elb_cov_dfi``,              commands against bank state and command pairs, decoded from DFI
``elb_tb_dfi_mon``
``elb_axi_sva``               AXI4 assertions bound into every master (both sides of the port)
``elb_tb_mem``                DFI PHY model and DDR4 devices with the timing checker (its own
                              specification); tests set its rules, flip stored bits, inject CA
                              parity errors, read the decoded mode registers
                              (``env.get_mr``)
``elb_dfi_ev``                DFI event log for a test that asks for it (``env.dfi_log_on``):
                              RESET_n and CKE changes and every command, per core cycle and
                              phase
============================  ==================================================================

Reference model rules
~~~~~~~~~~~~~~~~~~~~~

* A write takes effect at some point after its AW handshake and at the latest at its B
  handshake (B is posted once every granule is in the write pool). A read takes its data at some
  point between its AR handshake and the R beat. Per byte the model accepts every value that one
  of these serializations allows: a read whose AR handshake follows a write's B, on any port,
  must see that write or a later one; overlapping accesses in flight may be ordered either way;
  a read that overlaps a FIXED write burst may see any of its beats.
* Bytes that no write has covered since the DRAM was last reset are unknown: their data and the
  response of their granule cannot be checked. The tests fill their windows first and read only
  inside them; the scoreboard counts the R beats of never-written granules and the test fails
  when there are more than it allows (every test allows none).
* Decode error (address at or above ``MAP_CAPACITY``): SLVERR on every R beat and on B, nothing
  written.
* Exclusive access: a supported exclusive read (1, 2, 4, 8 or 16 beats, FIXED only with one, at
  most 128 bytes, aligned, over one or several granules) answers EXOKAY and sets a reservation;
  the exclusive write answers EXOKAY and writes when no write to any of its granules can have
  come between, OKAY and writes nothing when one certainly came between, and either when one may
  have. FIXED exclusive bursts of several beats answer OKAY and the write fails (the port's
  documented limit). An exclusive write that certainly
  fails (no matching reservation, unsupported burst) leaves the ID's reservation in place; one
  that may pass ends it.
* ECC: one flipped stored bit is corrected (data and OKAY); two flipped bits in a beat give
  SLVERR on the granule; a partial write merges into the old granule (read-modify-write) and
  poisons a granule whose old content is uncorrectable or unknown.
* Resets: a port reset drops the port's bursts in flight; their writes may or may not take
  effect (either value is accepted afterwards); a controller reset clears the DRAM image.
* A window a test declares lost (``lose_window``: its DRAM content is lost at a recovery start
  that follows, with requests still queued) is unknown until the test ends it: writes to it are
  not recorded, and its reads are counted as unknown beats, which the test allows.
* Address firewall: the model keeps a mirror of the region table (``elb_ref_firewall``), which
  the firmware model's firewall helpers (``elb_firewall_fw``) update as the register map says a
  write is taken (at once, or ignored under a lock). Every granule access of every burst (the
  split's walk: a WRAP burst from inside a granule visits it twice) is decided at the burst's
  address handshake: a denied read access answers SLVERR with data 0 on each of its beats, a
  write with a denied access answers SLVERR on B and writes only its allowed granules; a granule
  at or above the capacity is a decode error, never a violation; a denied exclusive read sets no
  reservation, a denied exclusive write writes nothing and leaves the reservations. In every test
  the table is in its reset state (region 0 allows everything) unless the test programs it.

Running
-------

``make test CFG=<vision_main|dashcam_lite> TEST=<name> SEED=<n>`` builds the testbench once per
configuration and runs one test; ``make regress`` runs the list ``dv/tests/ci_tests.txt``. Every
test starts from a random initial state (``+verilator+rand+reset+2``), ends with one line
``<test>: <n> passed, <m> failed`` (checked R beats and B responses; failures include scoreboard,
firmware, environment and memory-model errors) and exits non-zero on any failure. Options:
``+WATCHDOG=<core cycles>`` (default 400000), ``+DV_DEBUG`` (every AXI handshake),
``+DV_TRACE=<hex address>`` (the reference model's history of that granule), ``+DV_FULL_TRAIN``
or ``+DV_FAST_BOOT`` (the bring-up path, section "Bring-up paths"). For experiments,
register settings of the firmware model can be overridden: ``+DV_PAGE_POLICY``,
``+DV_PICK_MODE``, ``+DV_WR_HI_WM``, ``+DV_WR_LO_WM``, ``+DV_PROMOTE``, ``+DV_WR_QUOTA`` (every
port), ``+DV_RD_HP_RESERVE``; ``cam_mix`` also takes ``+DV_MAX_RD_OUT`` (read bursts outstanding
per port). The settings in use are printed (``[cfg]`` lines). Figures of the test plan are taken
without overrides.

Every test runs with refresh on and the memory model's ``refresh_interval`` rule (tREFI, at
most 8 postponed and 8 pulled in) checking it; a test that turns the rule off says so in its
output. ``+DV_REF_POSTPONE``, ``+DV_REF_PULLIN``, ``+DV_REF_PULLIN_IDLE``, ``+DV_ZQCS_INTERVAL``
and ``+DV_CTRLUPD_INTERVAL`` override the firmware's refresh, ZQCS and controller-update
settings (ZQCS and controller updates are off by default).

Tests
-----

=========================  ===================================================================
test                       what it does and checks
=========================  ===================================================================
``smoke``                  port 0: one granule write, then one read of it after its B
``single_port_random``     port 0: random bursts of every type, length and size, narrow and
                           unaligned, random IDs, decode errors above a halved capacity, R
                           and B backpressure, exclusive pairs, over a filled window
``all_ports_random``       every port, one shared window (cross-port overlaps), random
                           outstanding depth, R/B backpressure and W valid gaps per port,
                           decode errors, exclusive pairs on every port
``reset_traffic``          ``aresetn`` of one port under traffic (other ports complete and
                           check, the port works again); ``presetn`` during register traffic
                           (access lost, AXI undisturbed, register file keeps its values);
                           controller reset under traffic, then bring-up and traffic again
``random_init``            after reset from a random state: no response, interrupt or fault
                           output; every writable register reads its reset value; bring-up and
                           random traffic on every port
``stream_rd``              sequential 256-byte reads by one port, then by two ports, each over
                           eight tREFI and a half; fails when the DFI read-slot use of either
                           is below 90 % (printed with the port bound)
``col_rate``               column-command rate on the DFI, rank 0 with one open row per bank
                           (written first, open page policy): (a) two ports read one bank, a
                           column command every tCCD_L; (b) several ports read 256-byte bursts
                           over every bank group, one every tCCD_S (every core cycle in
                           ``vision_main``), each over at least 2,000 commands and two tREFI;
                           (c) the same as writes. A core cycle without a column command is a
                           lost slot when DDR4 timing allowed one to an open bank of the run
                           with a request queued in its pool (from the insertion logs, 10 core
                           cycles after insertion); a refresh owns the span from the last
                           column command before its closing precharge to the end of its
                           reopening (every bank with a queued request open again, tRCD met):
                           no slot of its closing part is lost, none of the span counts against
                           the supply, after the REF each bank counts from its ACT + tRCD, and
                           the rate is taken between column commands outside the spans
                           (refresh postponement 1, no pull-in, at least one REF per window).
                           Fails on any lost slot, on any other precharge, and in (a) and (b)
                           on a slot left without a queued request; (c) prints such slots as
                           port-limited. Prints each rate against its target and the window's
                           REF count
``idle_read_latency``      isolated one-granule reads to idle banks (closed page policy), one
                           every ~130 cycles over eight tREFI and a half; fails when the
                           first-beat latency beyond tRCD + CL (median or worst) is above 16
                           cycles for the reads that overlap no refresh window (a bank being
                           refreshed is not idle); prints the worst over all reads
``cam_mix``                ``vision_main``, each source paced to its offered rate: ports 0 and
                           1 ISP raster writes, 256-byte INCR bursts, 4.0 GB/s each; port 2
                           display raster reads, 256-byte bursts at AxQOS 15, 3.2 GB/s; port 3
                           encoder 2D block reads, 64 bytes x 16 lines at the 4 KB line
                           stride, 4.0 GB/s; port 4 CPU 64-byte random reads in 64 KB, 2.4
                           GB/s; port 5 DSP raster reads, 256-byte bursts, 4.0 GB/s (21.6 GB/s
                           offered, 84 % of peak); IDs 0 to 3, 16 reads and 8 writes
                           outstanding per port, R and B always ready. Address map: the reset
                           bit selection with BA1 XORed with the row bit of address bit 20;
                           the 64 KB frame regions sit at p MB, regions 2 and 3 on rank 1, so
                           the streams use four different groups of eight banks. The ISP ports
                           hold 12 write-data slots each, the write drain runs from 16 down to
                           4 queued writes, reads are promoted after 1024 core cycles. Prints
                           DQ utilization against 70 % (fails below it), per-port bandwidth,
                           row-hit rate, latency percentiles per port
``raw_cross_port``         write on one port, read of the same granule on another port right
                           after the B (must return the new data), plus reads racing the write
``ecc_error``              one and two flipped bits in the DRAM copy of a granule: corrected
                           read with ECC_CE and ``fault_ce``, uncorrectable read with SLVERR,
                           ECC_UE and ``fault_ue``; a full write repairs the granule
``partial_write``          narrow, unaligned, FIXED and random-strobe writes into a filled
                           window, interleaved with reads (read-modify-write)
``display_latency``        display raster reads at AxQOS 15 (class HIGH) paced at 3.2 GB/s
                           while the other five ports saturate without pacing (ISP writes,
                           DSP raster reads, encoder blocks, CPU reads); fails when the display
                           port's worst read latency is above 250 core cycles
                           (``vision_main``; ``dashcam_lite`` prints it as information) for
                           the reads counted (one refresh excepted: a read counts unless a REF
                           of its rank lies between its AR handshake and its first R beat or
                           its AR handshake is within tRFC after such a REF; a REF of the
                           other rank excepts no read), and the worst over all reads; firmware
                           settings as in ``cam_mix``
``display_latency_pw``     the display latency bound with partial writes in the background:
                           port 0 reads 256-byte INCR bursts at AxQOS 15, four outstanding;
                           ports 1 to 5 saturate with random reads and writes in one 4 MiB
                           window at AxQOS 0, 10 % of the writes partial and 20 % narrow;
                           RD_HP_RESERVE 16, SCHED_DRAIN 16 writes and 64 cycles,
                           SCHED_PROMOTE 512; fails when the worst display read latency of the
                           reads counted (one refresh excepted, as in ``display_latency``) is
                           above 250 core cycles (``vision_main``; ``dashcam_lite`` prints it)
``display_latency_bank``   the display latency bound with the background on the display's
                           banks: port 0 reads INCR bursts of 8 full-bus beats (256 bytes in
                           ``vision_main``, 64 in ``dashcam_lite``) sequentially from
                           0x2000000 at AxQOS 15, four outstanding; ports 1 to 5 at AxQOS 0
                           offer single-granule reads and writes without a break (up to 16 of
                           each outstanding per port, half of the writes with random byte
                           strobes, so read-modify-writes), every one to the rank and bank of
                           the display's next read (its oldest read not yet answered), in a
                           random bank group, a random one of the 16 rows above the display's
                           row and a random column, the address formed from the map (checked
                           back through it); the display row and those rows are written first.
                           Reset address map (``dashcam_lite``: the bring-up map, the reset
                           values do not fit it), open page policy, RD_HP_RESERVE 16,
                           SCHED_DRAIN 16 writes and 64 cycles, SCHED_PROMOTE 512; 16,000 core
                           cycles of load, the window closing when the display's last read is
                           answered. Fails when the worst counted display read latency (one
                           refresh excepted, as in ``display_latency``) is above 250 core
                           cycles (``vision_main``; ``dashcam_lite`` prints it), and prints the
                           reads counted and excepted. Progress of the other ports: fails when
                           a port completes no read (or no write) for longer than
                           ``SCHED_PROMOTE + 1 + (RN + WN - 1 + NP - 1) * tRC +
                           (postponement limit + 1) * tRFC + tRCD + CL + 18`` core cycles
                           between the window's start, its completions and the window's end
                           (transaction scheduler specification, "Promotion and aging" and
                           "Wait of a high-priority read": the oldest request is promoted
                           within SCHED_PROMOTE + 1 cycles and then waits at most for the pool
                           sizes' column commands of its bank, each a row change, a grant of
                           each other port, refresh at the postponement limit, and its own
                           access through the latency budget's 18 cycles of stages; 3,702 core
                           cycles in ``vision_main``). Every beat of every port is checked
``port_reset_async``       ``aresetn`` of each port in turn under traffic on every port, both
                           edges swept over eight offsets of the core cycle, held 1 to 40
                           cycles: no core-side handshake signal of a port (async FIFO core
                           sides, split outputs, requests and readies into the arbiter, the
                           write-slot pool and the return buffer) changes between two
                           ``core_clk`` edges; the other ports complete and check; with every
                           port idle every write-data slot and return-buffer entry is free
                           (test probes); the port works again
``port_reset_parity``      B and R async FIFO parity injected on each port (SLVERR,
                           PARITY_STATUS, FAULT_STATUS, FAULT_CNT as specified), cleared; then
                           ``aresetn`` of the idle port low for 1 to 40 cycles: no fault
                           output, status or count follows
``stat_bytes``             single FIXED bursts of 9 and 16 beats at the full bus width and
                           half of it, 16 four-byte beats and a 256-byte INCR, reads and
                           writes on the first and last port: STAT_RD/WR_GRAN and
                           STAT_RD/WR_BYTES of every port equal the granules of the port's
                           walk and beats x 2^AxSIZE (granules of 256 bytes and more in
                           ``vision_main``)
``refresh``                postponement 4, pull-in 4, pull-in idle time, ZQCS interval; every
                           port saturates both ranks for six tREFI, then six idle tREFI; own
                           model of the debt rule from the DFI log, from the last ZQCL of
                           init, training included, with a REF per rank for every interval
                           that expired in training but its last (owed count within -4..4,
                           the same count on the device's intervals at most 4, with the expiry
                           cycle known to +-4 cycles), ``REF_CNT`` equal to
                           the REFs on DFI, ``REF_POSTPONE_CNT`` and ``REF_PULLIN_CNT`` within
                           the model's counts, pull-ins in the idle phase, every ZQCS against
                           the owed flag of the ZQCS interval, idle-phase ZQCS within the issue
                           bound
``dfi_update``             controller-update windows every 2500 cycles and eight PHY update
                           requests (types 0 to 3) under random traffic on every port: no
                           command or data enable while ``dfi_ctrlupd_req`` or
                           ``dfi_phyupd_ack`` is high, request held as long as the
                           acknowledge and within MIN..MAX, every PHY request acknowledged
                           within ``PHYUPD_RESP``, window count and ``UPD_CNT``
``refresh_rmw``            the race of a refresh deadline mid read-modify-write on one bank:
                           postponement 1, every port keeps one row of rank 0 busy with
                           partial writes (three in four) and full writes, no port reads in
                           the phase; a REF at the limit, owed count never above it, a REF
                           between a read-modify-write read and its merged write; stored
                           words clean at the end, data read back and timing checked; owed count
                           from the last ZQCL of init on (a REF in every interval of training)
``ref_limit_rank1``        the staggered rank's refresh at the limit (tREFI / 8, postpone 8,
                           pull-in 0, CA parity on, writes to the last rank without a break):
                           its ``REF_STATUS`` deadline flag set from the device's expiry on
                           (stretched by a PHY update), its urgent REF within the sequencer's
                           bound of that expiry, one with a parity error issued again within
                           the interval; device debt never above 8, no ``REF_DEADLINE``
``power_down``             power-down on the idle timer: entry (CKE low, PWR_STATUS), refresh
                           while in power-down, wake latency of a read to a rank in
                           power-down, random gapped traffic, PWR_PD_CNT against the device
                           model's entries; the device model checks tCKE, tXP and commands
``quiesce``                Q-channel: deny before init; three quiesces under random traffic
                           (no AW/AR handshake and no ACT/RD/WR while quiesced, every burst
                           answered at the accept, STATUS.QUIESCED); one with self-refresh,
                           one with a timing apply while quiesced and traffic under the new
                           timings checked by the device model's new values; ``qactive``: low
                           in self-refresh with no request (refresh enabled), high once a
                           read is presented to the quiesced controller
``sr_r_backpressure``      self-refresh (quiesce with QUIESCE_CTRL.SR, then the idle timer)
                           while every R channel is stalled: entry with R held, accept only
                           after the R beats are taken, every beat delivered and checked
                           (``vision_main``; ``dashcam_lite`` prints it as information);
                           firmware settings as in ``cam_mix``
``ca_parity_replay``       CA parity on; random traffic on every port with parity errors at
                           random commands: one ALERT_n, one replay and one CA_PAR_CE per
                           error within the replay duration bound, every beat checked; then
                           errors in every replay attempt beyond the retry count: CA_PAR_UE,
                           SLVERR on the reads of the replay buffer, issue stopped until init
``alert_b2b``              parity error on a column command of back-to-back reads across bank
                           groups: the replayed column commands are the last ones issued, in
                           order, with their ACTs, and include the errant one
``fault_inject``           each detector and injection register of the safety unit in turn:
                           init and read-data timeouts, ECC, CA parity and RAM parity
                           injection; status, counter, class output, interrupt, cycles to the
                           output against the bound
``fault_detect``           each fault detector in turn: the DFI handshake watchdogs (the PHY
                           model holding the controller-update or low-power acknowledge or a
                           PHY update request, the controller's PHY update acknowledge later
                           than PHYUPD_RESP, a dropped read burst, dfi_init_complete late at a
                           re-initialization), the refresh deadline
                           (a refresh held off by a long PHY update, one postponement
                           allowed), replay-buffer parity and AXI async FIFO parity on each
                           channel with its marking; status, counter, detector status, class
                           output, interrupt, cycles from the cause to the output against the
                           detection bound plus 8; the withheld acknowledges raise nothing
``counters``               the statistics counters against the testbench's own counts: every
                           port fills its own region, then sends random reads (narrow and
                           unaligned) and whole-granule writes there; granules and AXI bytes per
                           port exact, row hits, misses and conflicts per port and per rank
                           exact against the DFI event log classified by the specification's
                           definition, latency buckets: totals exact and each cumulative count
                           within the AXI monitor's counts below the edge and the edge + 8 core
                           cycles (R always ready); two intervals with ``CLEAR_ON_SNAP`` sum to
                           the whole window; a snapshot holds while traffic moves on
``odt``                    a non-default ODT pattern per target rank (writes on every rank,
                           reads on the other rank, delays and lengths changed) with random
                           traffic over both ranks; the memory model checks ``dfi_odt`` of every
                           rank in every phase (rule ``odt_pattern``, also on in every other
                           test with the firmware's default pattern) and the test asserts that
                           every rank's ODT was driven
``ecc_writeback``          write-back of corrected data: full writes stored clean by the
                           testbench's own SECDED; a single-bit error planted in eight granules
                           that ports read (OKAY, data, ECC_CE, the log's address, beat and
                           syndrome against the testbench's code) leaves every stored word
                           clean with the model's data; with a full write of another port
                           racing each corrected read, the stored word holds the newer data;
                           the write-back queue: four corrected reads of one burst all written
                           back with no drop; with ``WB_QUOTA`` 1, twelve of one burst: each
                           granule written back or still holding its error, at least four
                           written back, ``WB_CNT`` and ``WB_DROP_CNT`` exactly the written and
                           dropped ones, and the full queue reached
``rmw_ue``                 the race of an uncorrectable read inside a read-modify-write: a
                           double-bit error planted before a partial write, or right after the
                           partial write entered the write pool and before its read reached
                           DRAM: the stored word is uncorrectable on every beat with the poison
                           pattern (never clean), B OKAY (posted), ECC_UE and the log's
                           record; a poisoned granule stays poisoned under a further partial
                           write; a single-bit error under a partial write merges clean; every
                           read-back of a poisoned granule answers SLVERR on every beat
``rmw_mix``                every port: random partial writes, full writes and reads on 16
                           granules of four banks under R/B backpressure and W gaps, every beat
                           checked against the model's merge, every stored word clean at the
                           end; prints the partial and full write granules, the latency of one
                           read-modify-write (insertion to the merged write's grant) and the
                           rate of 32 to open rows, against the specification's 26 cycles and
                           one per 6.5 cycles (asserted in ``vision_main``)
``scrub``                  patrol scrubber over 64 granules of one row, every 64 cycles, while
                           every port runs checked random traffic elsewhere: eight single-bit
                           errors corrected in DRAM within the first pass (stored words clean),
                           the double-bit granule still uncorrectable, logged (first record) and
                           faulted; stopped by polling software after the second pass:
                           SCRUB_GRANULES equals the scrub reads taken at the scrub port, at
                           most two results after the stop, SCRUB_PASSES the reads over 64
                           within one result, SCRUB_CE still 8, SCRUB_UE the reads of the
                           double-bit granule, ECC_CNT against them,
                           ECC_IRQ_STATUS.SCRUB_PASS set; a full write repairs the granule;
                           then a pass under a steady read load on every port (read pool kept
                           full) with ``SCRUB_AGE_LIMIT`` 256: every scrub read taken at the
                           latest one cycle after the first cycle from its offer plus the limit
                           with more than ``RD_HP_RESERVE`` entries free, some read escalated,
                           and the pass within the ECC specification's bound with its ``T`` and
                           ``Phi`` measured in the run (printed against it)
``wb_newer_write``         a write-back of corrected data never overwrites a newer write: for
                           every spacing of 0 to 40 core cycles from a read of a granule with
                           one flipped data bit to a whole-granule write of new data to it (on
                           another port, the same port, a random pair), a third port's read
                           after the write's B returns the new data and the stored word is
                           clean with it; the patrol scrubber (one read every 64 cycles over a
                           row of 64 such granules) against host writes pushed 0 to 63 cycles
                           after each scrub read's offer, in order and permuted: every granule
                           holds its host data, stored clean and read back
``replay_ecc_once``        ECC results of reads replayed by a CA parity alert are reported
                           once: CA parity on, ``ALERT_WINDOW`` 12 to 24, device parity errors
                           on the first command 16 to 48 nCK after a read's RD, one every 150
                           to 400 cycles outside a sequence; the scrubber (interval 8 to 12)
                           over 64 granules of one row with one flipped data bit each, at
                           least two passes and twelve alerts: ``SCRUB_GRANULES`` equals the
                           scrub reads taken, ``SCRUB_CE``, ``FAULT_CNT[ECC_CE]`` and
                           ``ECC_CNT[CE]`` the corrected ones (each read's granule classified
                           from the stored word when the read starts; a replayed read whose
                           own write-back reached DRAM before the alert may count as clean), no
                           assertion; before that, 48 such granules read once each from random
                           ports 4 to 40 cycles apart: data checked, ``FAULT_CNT[ECC_CE]`` and
                           ``ECC_CNT[CE]`` + 48
``min_bw``                 port 0 streams reads at LOW QoS with a read regulator (window 1024,
                           rate ``1024 / (4 * NP)``, depth 4, read reserve an eighth of the
                           pool) while every other port floods random reads at NORMAL; from
                           the arbiter's transfer log:
                           over every run of cycles meeting the guarantee's load condition the
                           regulated grants reach ``floor(T * R / W) - B - 1``, the condition
                           held in at least 95 % of the window, only port 0's reads carry class
                           REG, ``QOS_REG_RD_CNT`` equals the log's count; port 0's bandwidth
                           with and without the regulator printed (window of eight tREFI)
``interference``           raster reads (port 0) and random reads and writes (port 1) in other
                           rows of the same banks; the test finds a monitor window edge and
                           reads ``QOS_INTF_CNT``, ``GAP`` and ``STATUS`` once per window; sums of
                           ``ALONE`` and ``SHARED`` per phase (fill, boost off, boost on) equal a
                           shadow-row model over the arbiter's transfer log and the row hits at
                           column issue from the DFI event log; per window ``GAP`` and ``BOOST``
                           follow their definition; the boost engages above the threshold;
                           ``irq`` low in every cycle with ``IRQ_EN`` 0, boosted or not;
                           port 0's row-hit rate with and without the boost printed
``training``               write leveling, read gate and read data-eye training of every
                           populated rank against the PHY model's delay sets, one per rank
                           (selected by the command's chip select; the write-leveling strobe
                           by the rank in write-leveling mode), drawn from the seed with the
                           ranks seeded differently: every lane's trained taps of every rank
                           (``TRAIN_TAP[l][r]``) within one tap of that rank's true ``W``,
                           ``G``, ``E``; every step ran far enough on every rank (the model's
                           strobes with the rank in write-leveling mode and MPR reads per
                           rank, gate-mode and eye-mode reads); MR1 and MR3 back at their
                           programmed values; random traffic on every port into a window of
                           every rank with the lane-tap check on, no burst corrupted by a tap.
                           A second start with one lane of one rank out of range in one step
                           (seeded: rank, lane, step, and which side): ``TRAIN_STATUS`` names
                           exactly that lane and ``RANK``, no timeout or alert flag,
                           ``FAULT_STATUS.INIT`` set, no training-done interrupt or status. A
                           third start with the lane restored trains again and traffic checks
``train_alert``            a CA parity error on a command of each training step of each rank
                           (write leveling: the next MRS after the rank's first strobes; read
                           gate and read eye: the second MPR read after the step's first):
                           one ALERT_n and one ``CA_PAR_CE`` each, the step repeated, training
                           passes with every lane of every rank within one tap,
                           ``TRAIN_STATUS.REPEATS`` equal to the alerts, no ``INIT`` fault;
                           a second start with ``RETRY_MAX`` 2 and an alert at every start of
                           rank 0's read-eye step, three times: ``TRAIN_STATUS`` fail with
                           ``ALERT``, ``RANK`` 0 and ``REPEATS`` 2, ``FAULT_STATUS.INIT``, no
                           training-done; a third start trains, traffic checks
``dfi_tmo_once``           one detector per DFI handshake: the controller-update acknowledge
                           held past ``CTRLUPD_TIME.MAX``, a PHY update acknowledged later than
                           ``PHYUPD_RESP`` and one held past ``PHYUPD_MAX[2]``, the low-power
                           acknowledge held past ``PWR_LP.WAKE_MAX``, ``dfi_init_complete``
                           later than ``DFI_TMO_INIT`` at a second start with ``INIT_TIMEOUT``
                           below the delay too: each raises ``fault_ue`` once and ``fault_ce``
                           never, ``FAULT_STATUS`` holds ``DFI_TIMEOUT`` only, its counter
                           grew by one and no other class's, ``WDOG_STATUS`` holds the one
                           watchdog's bit; the late start completes and traffic checks
``init_grant_timeout``     the init sequencer's grant timeout at a re-initialization
                           (``INIT_TIMEOUT`` 2, below the MRS spacing, written once
                           dfi_init_complete has come): ``INIT`` on ``fault_ue`` within the
                           bound from the previous grant, status and counter; the next start
                           with the reset timeout brings the controller up
``power_corner``           a quiesce request withdrawn during its drain (R held): ``qaccept_n``
                           and ``qdeny`` never asserted, the Q-channel back in run, every burst
                           answered; power-down and then self-refresh from power-down on the
                           idle timers without a request (device model PDE and SRE counts,
                           ``PWR_STATUS``); the DFI low-power request left for a wake before
                           the PHY's acknowledge (requests fall within 48 cycles of their
                           rise); a declined low-power request (no acknowledge: requests fall
                           after ``PWR_LP.RESP``, state declined, no fault) and the wake from it
``refresh_corner``         refresh unit paths (device model's refresh_interval rule off, said in
                           the output): ``REF_CTRL.EN`` off for three tREFI (no REF or ZQCS on
                           DFI, ``REF_CNT`` unchanged) and on again (a REF of every rank within
                           two tREFI); the deadline flag of ``REF_STATUS`` with postponement 1
                           under a PHY update of tREFI - 16 cycles, without a ``REF_DEADLINE``
                           fault, cleared after the owed REFs; ``REF_STATUS.ZQCS_OWED`` during a
                           PHY update longer than ``ZQCS_INTERVAL``, a ZQCS of every rank after
                           it; after a self-refresh exit the first REF or ACT of each rank is a
                           REF; a controller-update window with every rank in self-refresh
                           (CKE stays low, ``UPD_CNT.CTRLUPD`` counts it)
``init_paths``             further starts after the firmware bring-up, each in the order of the
                           init specification's "Second start", with the trained taps kept:
                           ``SKIP_TRAINING`` (no strobe, no MPR read, ``TRAIN_STATUS`` idle,
                           traffic right with the kept taps), write leveling off, write
                           leveling only, no step and no self-test (the model's strobe and MPR
                           counts show which steps ran; training-done, no fault, taps within
                           one tap), a start while the first is pending and one while the
                           sequence runs (ignored: one dfi_init_start, one training-done), a
                           training wait beyond
                           ``INIT_TIMEOUT`` 1 (``TRAIN_STATUS`` fail with ``TIMEOUT``,
                           ``FAULT_STATUS.INIT``, no training-done) and the start after it
``safety_corner``          CA parity on; with ``REPLAY_CTRL.EN`` 0 one parity error gives one
                           ALERT_n, ``CA_PAR_UE`` and no ``CA_PAR_CE``, issue stopped, no replay
                           attempt, a quiesce request denied while stopped; with
                           ``ALERT_TIMEOUT`` 8 (below the ALERT_n pulse) one parity error gives
                           ``CA_PAR_UE`` by the time-out; an init start recovers each time and
                           data written afterwards reads back
``recovery_start``         CA parity on, random reads and writes on every port; an
                           uncorrectable stop (``REPLAY_CTRL.EN`` 0, then the ALERT_n time-out)
                           with requests queued; ports off (and the closed page policy) and
                           ``INIT_CTRL.START``: the init completes within a watchdog far below
                           ``INIT_TIMEOUT``, the stop ends, every queued request completes, and
                           data written afterwards reads back
``recovery_rmw``           CA parity on, adaptive page policy, random reads and writes of every port
                           in one 16 KB window, 10 % of the writes partial (up to 26 bursts
                           outstanding per port); an uncorrectable stop with read-modify-write reads
                           in flight: a parity error on the read-modify-write read of a partial
                           write seen inserted (``REPLAY_CTRL.EN`` 0), then a lost read-modify-write
                           read (the PHY model returns no read data for 1,000 cycles,
                           ``DFI_TMO_RD``); the stop as specified (``CA_PAR_UE``, ``fault_ue``,
                           ``STOPPED``, ALERT_n pulses, ``DFI_TIMEOUT``); 3,000 to 4,500 cycles
                           later ports off, ``INIT_CTRL.START``, training-done, ports on: every
                           write queued at the start issues after the init (the lost read's write
                           included), the pools and ``RMW_STATUS.WAIT`` drain within a bound derived
                           from the queued requests, every burst is answered, reads issued after the
                           errant command answer SLVERR, a progress watchdog fails a stopped
                           channel; then random traffic over the window passes the scoreboard
``recovery_rmw_pool``      CA parity on, ``RD_HP_RESERVE`` 0; four partial writes of one row wait
                           while their rank leaves self-refresh, then ``rd_pool`` + 8 port reads of
                           the last one's granule (RAW); a parity error on that write's
                           read-modify-write read (``REPLAY_CTRL.EN`` 0) loses it: the stop as
                           specified, at least and at most ``rd_pool`` - 1 port reads in the pool
                           (the last entry kept while the write is unmerged), the lost read
                           requested again and waiting (``RMW_STATUS.WAIT``); ports off,
                           ``INIT_CTRL.START``, ports on: the pools drain within the bound of
                           ``recovery_rmw`` (progress watchdog), every queued write issues after the
                           init, the read-modify-write read before the write and the port reads
                           after it, every read beat OKAY with the write's strobed bytes (SLVERR
                           only after a poisoned merge); then random traffic passes the scoreboard
``alert_rd_lost``          CA parity on, ``DFI_TMO_RD`` 50; random reads and writes of every port in
                           one window (128 KB, 16 KB in ``dashcam_lite``), 30 % of the writes
                           partial, about 130 bursts accepted in ``vision_main``; a one-granule
                           probe read outside the window; the PHY model returns no data for the
                           reads issued in 1,000 cycles: (1) from the probe's read on, under
                           traffic; (2) from the end of the ALERT_n pulse of a parity error on the
                           probe's read, while ``REPLAY_STATUS.ACTIVE`` is 1 (the replayed reads
                           among them). Each time ``DFI_TIMEOUT`` on ``fault_ue`` within
                           ``DFI_TMO_RD`` plus the reporting, ``WDOG_STATUS.RDDATA`` alone,
                           ``CA_PAR_UE`` within the drain and the buffer's release after the
                           timeout, each counted once, no ``CA_PAR_CE``, ``STOPPED`` 1 and
                           ``ACTIVE`` 0, requests queued; about 5,000 cycles later ports off,
                           ``INIT_CTRL.START``: training-done and ``STATUS.INIT_DONE`` within the
                           watchdog of ``recovery_start``, the stop ended; every read burst
                           outstanding at the stop answered with all its beats, the port reads of
                           the replay buffer (the probe's among them) SLVERR, every queued write
                           issued after the init, the pools drained within the bound of
                           ``recovery_rmw``; beats checked until the loss, then random traffic
                           over the window passes the scoreboard
``recovery_scrub``         CA parity on, ``REPLAY_CTRL.EN`` 0; the patrol scrubber over the whole
                           capacity (``SCRUB_INTERVAL`` 8, ``SCRUB_AGE_LIMIT`` 32, its first 1,024
                           granules written) under random reads and writes of every port, 10 % of
                           the writes partial; one parity error, armed once a scrub read has waited
                           16 cycles in the read pool (case 1) or right after a scrub read's column
                           command, the port window off the scrubber's bank (case 2): at the stop
                           ``SCRUB_STATUS.IN_FLIGHT`` is the scrub reads taken without a column
                           command (those in the replay buffer left it), ``SCRUB_GRANULES`` the
                           results at the scrub port; about 3,900 cycles later ports off,
                           ``INIT_CTRL.START``: while the init runs the same reads in flight, no
                           result or count since the alert; an offer pending at the start stays
                           (``WAITING``, ``SCRUB_ADDR`` its granule), is the first read taken after
                           it and the next read is at ``SCRUB_START``; with none pending no offer,
                           ``SCRUB_ADDR`` = ``SCRUB_START`` and the first read taken there;
                           training-done, ``SCRUB_INTERVAL`` 0, ports on: every scrub read queued
                           at the start and every one taken after it issues once on the DFI with
                           one result, ``SCRUB_GRANULES`` grows by their number, ``SCRUB_CE`` /
                           ``SCRUB_UE`` by the classes of their stored code words (own SECDED),
                           ``SCRUB_PASSES`` not; no scrub read in flight or offered after the
                           drain (bound and watchdog of ``recovery_rmw``); every queued write
                           issues after the init; then random traffic passes the scoreboard
``replay_no_bank_issue``   CA parity on, row-missing traffic on every rank, open and adaptive
                           page policy, parity errors on ACT, PRE, PREA, REF, ZQCS, RD and WR
                           in turn: from the DFI log, no PRE, RD, WR or unpaired ACT of a bank
                           machine between the sequence's PREA and the resume
                           (``a_no_issue_in_replay`` too)
``crc_no_bank_issue``      write CRC on, 80 % writes, row-missing traffic, eight CRC pulses with
                           ``CRC_CTRL.RETRY_EN`` 0 and eight with 1: the DFI check of
                           ``replay_no_bank_issue`` over each sequence
``alert_power_down``       CA parity on, ``PD_IDLE`` 16: a CA-parity-wide ALERT_n pulse while
                           every rank is in power-down, six times: ``CA_PAR_CE`` within the
                           sequence's bound plus one power-down exit per rank, no command while
                           CKE is low (device model), no uncorrectable fault, data read back
``ref_deadline_alerts``    CA parity on, open page, tREFI / 8, ZQCS every 900 cycles, a parity
                           error every 150 to 400 cycles (rotating command kinds, restarts
                           within ``RETRY_MAX``): no refresh rule of the device model flagged,
                           no ``REF_DEADLINE``, no uncorrectable fault
``ref_deadline_restarts``  the setup of ``ref_deadline_alerts`` with the device model's ALERT_n
                           width drawn per error from 30 to 100 nCK and up to ``RETRY_MAX`` (3)
                           restarts per sequence; errors aimed, while ``REF_STATUS`` shows a rank
                           at the postponement limit or one short of it, at that rank's next REF
                           and at the other rank's REF or ZQCS that follows a REF within the
                           alert window: no device model rule flagged (at most 8 postponed;
                           ``refresh_periodic`` off once a rank has had P + I - 1 REFs handed
                           back by the hand-back rule, past the pull-in bound of "Refresh per
                           rank"), no ``REF_DEADLINE``, no ``CA_PAR_UE``, no ``fault_ue`` rise,
                           an alert for at least half of the errors and for an aimed error of
                           each kind, ``CA_PAR_CE`` counted, every beat checked
``ref_urgent_alerts``      CA parity on in persistent mode (MR5 A9), open page, tREFI / 8,
                           write-drain watermarks 1 and 0 and sequential writes of every port on
                           every rank without a break (the refreshes wait until urgent); per
                           case, once rank r is at the limit (the device model owes 8, or the
                           ``REF_STATUS`` deadline flag where the device runs ahead after
                           hand-backs of REFs it executed): a parity error on the rank's next
                           REF (the one at the limit) or on the PREA before it (the REF inside
                           the alert window), then one per restart, each once
                           the previous alert has fallen: the first on the rank's next REF the
                           device checks (the REF issued again for the ignored one), every other
                           one on the sequence's MR5 write to r; every rank, both targets, 1 and
                           3 restarts, 6 with ``RETRY_MAX`` 6: the device never owes more than 8
                           refreshes (model rule and the test's watch of its debt), no
                           ``REF_DEADLINE``, an alert per error, ``REPLAY_STATUS.ACTIVE`` after
                           the first; once ``ACTIVE`` has fallen ``STOPPED`` 0, ``ATTEMPTS``
                           1 to the alerts, ``LAST_LEN`` at least 1, ``CA_PAR_CE`` without
                           ``CA_PAR_UE``, ``fault_ce`` low again after the clear; the sequences
                           counted by ``FAULT_CNT[CA_PAR_CE]``: one, or one or two where the
                           error aimed at the REF finds it not issued again in the refresh window
                           before the PREA; that re-issue in at least one case; every
                           region read back
``ref_trc``                tRC longer than tRAS + tRP, ``REF_CTRL.POSTPONE`` 1, random traffic
                           on every rank, then self-refresh: every REF and SRE at least tRC
                           after the rank's last ACT (device model rule tRC); under the traffic
                           the device model's refresh debt at most ``P`` in every cycle, and
                           ``REF_CNT`` up by the span's intervals plus the debt at its start
                           (negative after pull-ins) minus ``P``
``wr_recovery``            tWR 20 or 24 nCK (tRTP of the same MR0 code) in DDR4-1600, so that
                           write recovery is longer than tRAS; open page, writes and reads in
                           a few rows of a few banks per port: from the DFI log every PRE at
                           least AL + CWL + 4 + tWR after the write to its bank, at least 40
                           such PREs (device model rule tWR too)
``ap_lockout_maint``       tRAS above the bin (tRAS + tRP longer than tRC), closed page
                           policy, tREFI / 4, ``REF_CTRL.POSTPONE`` 1, ZQCS every 600 cycles,
                           random traffic, then self-refresh: from the DFI log every REF and
                           ZQCS at least tRP after the internal precharge of each RDA / WRA
                           (tRAS lockout), at least 4 of them within 8 nCK of a bound only the
                           lockout sets (device model rule tRP too)
``firewall``               address firewall (section "Address firewall" below): reset state;
                           directed denials and allowed neighbours one burst at a time (log
                           records, ``FW_CNT``, ``FAULT_CNT``, class output within the
                           detection bound plus 3, both fault kinds); four random rounds of
                           random tables and random traffic on every port, every granule
                           decided by the model; the table opened again
``firewall_lock``          firewall locks: region lock, global lock, ignored writes counted in
                           ``FW_LOCK_CNT``, absent registers, core reset clearing them
``wr_crc_rate``            write CRC on: at least 2,000 writes over alternating bank groups;
                           every write-to-write distance at least 5 nCK on the DFI phases, no
                           lost slot, the write column rate printed against one per 5 nCK;
                           every write's CRC checked by the device model, no mismatch (section
                           "Write CRC" below)
``wr_crc_inject``          write CRC and CA parity on: INJ_CRC, PHY bit errors in the CRC and
                           the data UIs, a CA parity pulse, a CRC pulse inside a parity pulse,
                           ALERT_n glitches: classes, counts, fault outputs, read-back (section
                           "Write CRC" below)
``wr_crc``                 write CRC with its retry: random traffic of every port, PHY bit
                           errors in 1 % of the write bursts; every read beat, the retry counts
                           against the injected errors (section "Write CRC retry" below)
``wr_crc_persist``         a write that fails its CRC every time: retries up to
                           ``CRC_CTRL.RETRY_MAX``, then ``WRITE_CRC`` uncorrectable within its
                           bound, issue stopped, recovery by init (section "Write CRC retry")
``wr_crc_rd_hold``         reads right behind suspect writes to the same granule, forwarding
                           off: the new data after the retry (section "Write CRC retry")
``wr_crc_race``            CRC alerts meeting a CA parity alert, refresh, ZQCS, DFI updates,
                           power-down entry and a quiesce request (section "Write CRC retry")
``apply_restart``          a shadow write while a requested timing apply waits for the
                           quiesced channel (after its conversion, under traffic): the apply
                           stays pending, ``APPLIED`` clear; the commit after the traffic
                           carries the second shadow value (row-miss read latency grown by
                           the converted tRCD + 20 nCK, not + 40 nCK), ``APPLY_DONE`` set
``fault_both``             a fault of each kind while one of the other kind is set:
                           ``DFI_TIMEOUT`` (controller-update acknowledge held) with ``DECERR``
                           set, then ``DECERR`` with ``DFI_TIMEOUT`` set: the output of the new
                           class rises within its bound, the other stays high, ``FAULT_STATUS``
                           holds both, each clear drops only its own output, counters +2 / +1
``closed_mix``             closed page policy, 64 granules in two rows of four banks: random
                           single-granule reads and whole-granule writes of both ports queued
                           at once (some reads at AxQOS 15), then rounds of two to four writes
                           to one row with one or two reads slipped in; scoreboard and device
                           model checks; the command pairs PRE-RDA, RD-WRA, RDA-WR, RDA-WRA and
                           WRA-RDA of the rank counted from the DFI log and printed
                           (``cg_pair_rank``)
=========================  ===================================================================

In every test the memory model checks every MRS value against the MR registers as written over
APB (rule ``mr_program``: only the documented training mode bits may differ). The lane delays and
the debug option ``+PHY_TAPS_ZERO`` (zero delays, training skipped) are described with the
memory model (``dv/models/README.rst``).

The performance tests (``stream_rd``, ``idle_read_latency``, ``cam_mix``, ``display_latency``)
measure over eight tREFI and a half, print the window with its REF and ACT counts, and fail when
the window is shorter than eight tREFI. The window opens only once the refresh of every rank is
in steady state under the test's load, with the firmware's limits (8 postponed, 8 pulled in):
after bring-up an idle rank pulls refreshes in, and under load it first spends that credit and,
under a saturating load, then postpones up to the limit, so that a window opened at once may hold
no REF. The steady state is taken from the DFI side (the memory model's REFs per rank and its
interval rule's debt, REFs due minus REFs issued): a rank is steady from a REF that comes at least
half a tREFI after the rank's previous REF with a debt before it no lower than before that REF
(the pulled-in credit is spent, or kept full at one REF per interval on a rank idle enough; the
REFs of a pull-in run come closer together); ``display_latency`` in ``vision_main`` (five ports
saturating) also requires that REF to be one forced by the postponement limit (debt at least P). The tests wait at most 32 tREFI
for it (else they fail), print where each rank became steady, and fail when the window holds
fewer than floor(window / tREFI) - 1 REFs of any rank.

Bring-up paths
~~~~~~~~~~~~~~

The firmware model brings the controller up in one of two ways; both follow the required order
and print ``[cfg] bring-up: ...`` with the path and why it was chosen.

* Full training: the firmware model enables every training step (``TRAIN_CTRL``), waits for the
  training-done interrupt, checks ``TRAIN_STATUS`` and ``FAULT_STATUS.INIT``, and, when the
  controller has training built (``+DV_TRAINING=1``, the default), checks every lane's trained
  taps and eye edges (``TRAIN_TAP``, ``TRAIN_EYE``) against the PHY model's true delays, which
  are drawn per run from ``+SEED``.
* Fast boot, as firmware does with the delay taps stored by an earlier boot (register
  specification, "Training": software programs ``TRAIN_TAP`` before ``INIT_CTRL.START`` for
  the steps it skips): before the start the firmware model writes ``TRAIN_TAP`` of every
  populated rank and lane with the stored taps and sets ``INIT_CFG.SKIP_TRAINING``
  (``TRAIN_CTRL`` keeps every step enabled, so the skip bit alone skips them); every other step
  of init runs as in the full bring-up (power-up, MRS, ZQCL, the ECC boot self-test). The stored
  taps are the PHY model's true delays of that rank and lane with an offset drawn per lane from
  ``+SEED``, as a passing training may leave them: write leveling and read eye within one tap,
  read gate at or one above the true delay. After the interrupt the firmware model checks what
  the specification states for a start without training: ``TRAIN_STATUS`` reads 0 (step idle,
  no error, rank and repeat count cleared at the start), ``TRAIN_TAP`` reads back the programmed
  value on every rank and lane, ``TRAIN_EYE`` reads 0, ``FAULT_STATUS.INIT`` is clear.

Both paths check the irq pin and ``IRQ_STATUS.TRAIN_DONE``, ``STATUS`` (``INIT_DONE`` and
``TRAIN_DONE`` set, ``INIT_BUSY`` clear) and that the irq pin falls after the clear. In both the
PHY model corrupts the data of a lane whose taps are off, so a wrong tap in use fails the
scoreboard. ``dashcam_lite`` runs the full training bring-up in every test. ``vision_main`` runs
the fast boot in every test except those below, whose subject is init, training, the ECC boot
self-test, ZQ calibration, the PHY's delays or reset and recovery (the list is
``elb_dv_cfg::full_train_test``). ``+DV_FULL_TRAIN`` or ``+DV_FAST_BOOT`` selects either path for
any test in either configuration; ``+PHY_TAPS_ZERO`` keeps its own debug path.

=======================  ======================================================================
test (full training)     reason
=======================  ======================================================================
``init_mr``              MR values and order of the init sequence, training's MR mode changes
                         included
``init_paths``           further starts with training steps and the self-test on and off
``init_grant_timeout``   grant time-outs of the init sequence, training commands included
``training``             the training steps against the PHY model's delays
``train_alert``          CA parity alerts during training
``bist_fail``            the ECC boot self-test's failure and the init after it
``random_init``          reset from a random initial state, then the bring-up
``reset_traffic``        controller reset under traffic and the bring-up after it
``dfi_tmo_once``         the DFI init handshake watchdog at a second start
``fault_detect``         a late ``dfi_init_complete`` at a re-initialization, ``INIT_TIMEOUT``
``fault_inject``         ``dfi_init_complete`` withheld, the PHY's read latency raised, init
                         started again
``ca_parity_replay``     recovery by a second init start after an uncorrectable replay
``safety_corner``        recovery by a second init start after each case
``recovery_start``       recovery by init start from an uncorrectable stop, requests queued
``wr_crc_persist``       recovery by init start after an uncorrectable write-CRC stop
``refresh``              the refresh obligation from the ZQCL of init, through training's
                         refresh windows; ZQ short calibration
``refresh_corner``       ZQ short calibration (owed ZQCS), refresh around self-refresh exit
=======================  ======================================================================

Each bring-up also prints where its core cycles went (``[fw] bring-up profile``: register
programming, power-up to the first MRS, the MRS commands, the ZQCL commands, the ECC self-test,
the waits between them, training from its first MRS to the interrupt, and the checks after it),
taken from the DFI pins and the self-test's start and done. Measured by ``make test
CFG=vision_main TEST=smoke SEED=1``, with ``PLUSARGS=+DV_FULL_TRAIN`` and without: the full
training bring-up takes 20,337 core cycles
(training 14,984, register programming 3,133, the checks after the interrupt 1,532, power-up 406,
the waits of tZQinit beside the self-test 184, the self-test 66, MRS 26, ZQCL 6); the fast boot
(register programming with the stored taps, the checks, power-up, self-test, MRS and ZQCL, no
training): README, known issues ("CI on two cores").

Features, tests and cover points
--------------------------------

=======================================  ===========================  ==========================
feature                                  tests                        cover points
=======================================  ===========================  ==========================
AXI INCR, WRAP, FIXED, every length      single_port_random,          ``cg_req.x_burst_len``,
and size, narrow, unaligned              all_ports_random             ``x_burst_size``,
                                                                      ``cp_narrow``,
                                                                      ``cp_unaligned``
AXI IDs, per-ID order, different IDs     single_port_random,          ``cg_req.x_dir_burst``
passing                                  all_ports_random, cam_mix
R and B backpressure, W valid gaps       all_ports_random,            AXI assertions
                                         reset_traffic                ``a_b_hold``, ``a_r_hold``
Write posting, read-after-write order    all_ports_random,            ``cg_resp.x_dir_resp``
across ports                             raw_cross_port
Exclusive access (EXOKAY, failed write)  excl_access,                 ``cg_req.x_dir_lock``,
                                         single_port_random,          ``cg_resp`` EXOKAY bins
                                         all_ports_random
Decode error (SLVERR, no write)          decode_error,                ``cg_resp`` SLVERR bins
                                         single_port_random,
                                         all_ports_random
Read timeout (SLVERR, late data          read_timeout                 fault status checks
dropped), write timeout fault
ECC correct and uncorrectable            ecc_error                    fault status checks
Partial writes (read-modify-write)       partial_write, rmw_mix,      ``cg_rmw_wr``,
                                         rmw_ue, refresh_rmw,         ``cg_rmw_merge``, stored
                                         unit ``ecc_rmw``             words by own SECDED
Bank state and command pairs             every test with traffic,     ``cg_cmd.x_cmd_state``,
                                         closed_mix                   ``cg_pair.x_pair``,
                                                                      ``cg_pair_rank``
Firmware bring-up order, MR values       init_mr, every test          memory model MR decode,
                                                                      DFI event log
Register reset values, access types,     apb_regs, random_init,
PSLVERR, shadowed timing apply           apply_restart
Random initial state                     every test, random_init
Port, APB and controller reset           reset_traffic,               core-side signals only
                                         port_reset_async,            at core_clk edges; slots
                                         port_reset_parity            and entries returned
Single-port and two-port streaming       stream_rd                    fails below 90 %
Isolated read latency                    idle_read_latency            fails above 16 cycles
Camera mix                               cam_mix                      fails below 70 % DQ
Refresh, postponement, pull-in,          refresh, dfi_update,         refresh_interval rule,
ZQCS, controller and PHY update          refresh_rmw,                 update monitor
                                         refresh_corner,
                                         ref_limit_rank1, every test
Power-down, self-refresh, quiesce        power_down, quiesce,         device model CKE and
                                         sr_r_backpressure,           power-state rules
                                         power_corner
CA parity replay (ALERT_n)               ca_parity_replay,            memory model injection
                                         alert_b2b, safety_corner,
                                         alert_rd_lost, unit
                                         ``safety_alert``
REF hand-back of an alert's window       ref_urgent_alerts,           device model refresh
                                         ref_deadline_restarts,       debt, REF counts per
                                         unit ``safety_refback``      rank of the bench
Training (write leveling, gate, eye)     training, train_alert,       PHY model training counts,
of every rank, alert during training     init_paths, every test
                                                                      rules ``wrlvl_strobe``,
                                                                      ``rdlvl_mpr``,
                                                                      ``mr_program``
Scrubber, error log, write-back          scrub, ecc_writeback,        scrubber and log
                                         ecc_error, unit              registers, ``cg_wb``,
                                         ``ecc_scrub``                ``cg_scrub``, stored
                                                                      words by own SECDED
QoS classes, display worst latency       display_latency, cam_mix,    fails above 250 core
with five ports saturating               display_latency_pw,          cycles
                                         display_latency_bank
Fault detectors: DFI handshake           fault_detect, fault_inject,  ``cg_fault.x_cls_out``,
watchdogs, refresh deadline, RAM and     fault_inject_data,           ``x_cls_irq``,
async FIFO parity, init timeout, lost    dfi_tmo_once,                ``cg_det.x_det_out``
read, one detector per handshake,        init_grant_timeout,
faults of both kinds at once             fault_both
Minimum-bandwidth regulators             min_bw                       figures printed
Interference monitor and boost           interference                 figures printed
Address firewall: regions, overlaps,     firewall, firewall_lock,     ``cg_fw_gran``,
permissions per port, secure-only,       unit ``port_fw``             ``cg_fw_burst``
violation log, fault class, locks
Multi-granule exclusives, competing      excl_access
writes, bursts breaking the AXI
exclusive rules
Source grouping                          grouping                     ``cg_grp``
Write CRC: 10-UI bursts, CRC per byte    wr_crc_rate, wr_crc_inject,  ``cg_crc_wr``,
lane, 5-nCK write spacing on any phase,  ``cam_mix`` with             ``cg_crc_alert``
INJ_CRC, ALERT_n classification (glitch, ``+DV_WR_CRC=1``, unit
write CRC, CA parity), fault class       ``wr_crc``
``WRITE_CRC``
Write CRC retry: retention of issued     wr_crc, wr_crc_persist,      ``cg_crc_retry``,
writes, re-issue on a CRC alert, read    wr_crc_rd_hold,              ``cg_crc_hold``,
hold, retry limit, correctable and       wr_crc_race, ``cam_mix``     ``cg_crc_alert``
uncorrectable ``WRITE_CRC``              with ``+DV_WR_CRC=1``
                                         ``+DV_CRC_RETRY=14``
=======================================  ===========================  ==========================

Write CRC
---------

Written from the DDR4 standard (write CRC: polynomial, frame format and data bit mapping; CRC
error handling; write timing with CRC) and from the DFI interface, command scheduler, safety
monitor and register specifications ("Write CRC and the 10-UI burst", "Write bursts with CRC",
"ALERT_n classification", "Write CRC"). The reference model and the scoreboard know nothing of the
CRC; the device model and the PHY model do (``dv/models/README.rst``).

* Device model: with MR2 A12 every executed write burst is 10 UI (``dfi_wrdata_en`` for 5 nCK);
  its CRC is checked per byte lane with a bit-serial CRC-8 written from the standard's definition
  over the standard's frame (``D[8n + k]`` = DQ ``n`` in UI ``k``, ``D[64 + k]`` = DM_n in UI
  ``k`` while DM is on); the data is stored as received; each failed burst is recorded; a
  mismatch sets MR5 A3 and pulls ALERT_n low tCRC_ALERT (3 to 13 ns) after the burst for
  tCRC_ALERT_PW (6 to 10 nCK), both drawn from the seed. UI 9 all ones (rule ``crc_frame``). A
  mismatch the PHY did not cause fails the run (rule ``wr_crc``) unless the test announced it.
  Timing: write bursts 5 nCK on DQ, write to write at least 5 nCK (``wr_to_wr_crc``), tWR and
  tWTR_S/L from the end of the 10-UI burst, and with DM on too the standard's tWR_CRC_DM and
  tWTR_x_CRC_DM. The firmware model turns DM off with CRC (the controller writes full strobes).
* PHY model: bit errors in chosen write bursts on the wire (by count, rate or address; in UI 0
  to 8, the data UIs or the CRC UI; plusargs ``+PHY_WR_ERR_*``), ALERT_n glitches, and a record
  of every ALERT_n low run with its width and cause.
* ``wr_crc_rate``, both configurations: as ``col_rate`` (c) with CRC on, from the DFI event log in
  DRAM clocks: a distance above 5 nCK outside the refresh spans is a lost slot when a write was
  queued (inserted at least 10 core cycles before) to a bank group whose last write is at least
  tCCD_L + 1 core cycle back, else port-limited. Target one write per 5 nCK: 0.8 per core cycle
  in ``vision_main``, 0.4 in ``dashcam_lite``.
* ``wr_crc_inject``, both configurations: the alert window programmed to cover WL + 5 nCK +
  tCRC_ALERT maximum (the safety specification leaves that to software), ``ALERT_CLS.GLITCH_MIN``
  3. One cause at a time, each on single writes: INJ_CRC in one random lane, three times (one
  pulse each, ``ALERT_CNT.CRC`` + 1, ``WRITE_CRC`` on ``fault_ue`` within the pulse, the
  classification register and the fault pipeline, ``ALERT_STATUS`` last class and width, the
  device model's announced mismatches, ``INJ_CRC_STATUS``, no pulse without an injection); one
  PHY bit error in the CRC UI, twice; one- and two-bit PHY errors in the data UIs (the device
  stores corrupted data; the replay of the window re-sends the write, which the read-back at the
  end checks); a CA parity error on a write (one long pulse, ``ALERT_CNT.PARITY`` + 1,
  ``CA_PAR_CE``, no ``WRITE_CRC``); a CRC pulse inside a parity pulse (data bit errors in the first
  of two back-to-back writes, a parity error on the second): the PHY model must show both low in
  one nCK, the monitor one parity pulse, and the corrupted write must read back right; glitches
  of 1 and 2 nCK (``ALERT_STATUS.GLITCH`` + 2, no count, no fault, no replay's MRS) and a pulse of
  exactly ``GLITCH_MIN`` (write CRC).
* ``cam_mix`` with ``+DV_WR_CRC=1`` in ``vision_main`` prints the DQ utilization of the data UIs
  (the CRC UIs are not counted) against the 70 % target, beside the CRC-off figure of the CI
  run.
* Unit ``wr_crc`` (``dv/unit/wr_crc``): ``elb_dfi_wr`` in both configurations at once against the
  same reference CRC (itself checked against polynomial division): enable and data positions for
  every slip, the data words, per lane the CRC of UI 8, UI 9 all ones, mask 0 in UI 8 and 9;
  random, all-zero, all-one and walking single-bit frames (data and DM_n) and their complements
  in every lane; INJ_CRC counts, lanes, cancel and status, no injection with CRC off; data starts
  on every DFI phase.
* Not tested: write CRC with DM on (the firmware model turns DM off), BC4 and x4 frames (not
  built). The retry: section "Write CRC retry".

Last run (this revision): ``make utest UTEST=wr_crc`` passes seeds 1 and 2 (84,570 and 84,582
checks, none failed); on the previous DFI write path, whose frame was the transpose of the
standard's bit mapping, it failed every CRC word of a non-symmetric lane and passed everything
else. Planted faults in copies of the write path, each killed by ``wr_crc``: on this revision's
write path the frame's bit order reversed (19,894 CRC checks fail); on the previous one, UI 9
driven as zeros (the UI 9 checks), an injection taken with CRC off (``INJ_CRC_STATUS`` and the
CRC-off check), the write's slip dropped from ``dfi_wrdata_en`` (the design's own event-line
assertion stops the run first). ``make utest UTEST=mem_selftest`` passes (306 checks) with the CRC additions of the
device model. In ``dashcam_lite`` (after the DFI assertion's write-enable run rule was corrected to 5 phases
with CRC): ``wr_crc_rate`` seed 1 passes, 4,635 writes in the window, all 4,566 counted distances
at 5 nCK, no lost slot, 0.40 writes per core cycle against 0.40 (two of five core cycles), 6,176
bursts CRC-checked without a mismatch; ``wr_crc_inject`` seed 1 passes (79 checks: every case
above, ``WRITE_CRC`` on ``fault_ue`` 6 to 10 core cycles after the pulse's fall against 12, the
overlapped pulse 48 nCK classified CA parity with both causes low together, the corrupted writes
read back right). Not run: both tests in ``vision_main`` and ``cam_mix`` with ``+DV_WR_CRC=1``,
so the ``vision_main`` write column rate and DQ utilization with CRC are not measured yet.

Write CRC retry
---------------

Written from the safety monitor specification ("Write-CRC retry": CRC window, retention, read
hold, retry sequence, limit, detection bounds, registers), the architecture ("Write CRC with
retry") and the DDR4 standard (tCRC_ALERT, tCRC_ALERT_PW, the CRC error status MR5 A3 cleared by
an MRS). Every test turns write CRC and the retry on as firmware would (``DFI_CTRL.WR_CRC_EN``,
MR2 A12, DM off, ``CRC_CTRL.RETRY_EN``) and programs ``CRC_WINDOW`` at the specification's bound
for the testbench's PHY (command delay 0, no ALERT_n delay beyond its output register):
``ceil((AL + CWL + PL + 5 + ceil(13 ns / tCK) + R - 1) / R) + 2``. The reference model knows
nothing of the retry: the data must simply be right.

* Device model (``dv/models/README.rst``, "Write CRC retry tracker"): the data is stored as
  received, every failed burst is recorded with its address, and the tracker follows each
  failed burst until a later write carries its sent data (repaired) or other data (superseded),
  counts reads of the granule before the repair (held-read candidates) and the first read after
  it (re-issued), and counts the writes re-sent after each mismatch. Every test ends with no open
  failure (a missing retry) and checks the model's own storage (every open failure's granule
  holds the received data). A missing or misordered retry therefore shows three ways: an open
  failure, a scoreboard mismatch on a later read (three bit errors in the data UIs put two in one
  beat in about a third of the bursts, beyond the SECDED code), or ECC errors beyond the reads of
  failed bursts.
* ``wr_crc``, both configurations: every port random full-strobe bursts with R and B
  backpressure, PHY errors of three bits in the data UIs of 1 % of the write bursts, the region
  read back after the traffic. Checks: every read beat; device-model mismatches = bursts
  corrupted with CRC on minus the undetected ones; ``ALERT_CNT.CRC`` = CRC pulses on the DFI;
  0 < ``FAULT_CNT[WRITE_CRC]`` (one per sequence) <= ``CRC_STATUS.RETRIES`` <= ``ALERT_CNT.CRC``;
  ``CRC_STATUS.UE`` 0 and nothing retained when idle; ``WRITE_CRC`` correctable (``fault_ce``,
  no ``fault_ue``), issue never stopped; no ``ECC_UE`` and no more ``ECC_CE`` than reads of failed
  bursts; the tracker as above.
* ``wr_crc_persist``, both configurations: ``CRC_CTRL.RETRY_MAX`` 2, every write burst to one
  granule corrupted, one write to it: ``RETRY_MAX + 2`` CRC pulses and as many failed bursts at
  that address in the device model; ``fault_ue`` within ``cyc(10 nCK) + max(3, D + 2) + 2 *
  replay_depth + 3 + 1`` of the last pulse's fall ("Detection bounds", plus one cycle of
  sampling); ``WRITE_CRC`` set, ``CRC_STATUS.UE`` + 1, ``REPLAY_STATUS.STOPPED``; no ACT or column
  command for 2,000 cycles with reads queued; the granule holds the last data received; then
  ``INIT_CTRL.START`` recovers and new data reads back.
* ``wr_crc_rd_hold``, both configurations, forwarding off (``SCHED_CTRL.FWD_EN`` = 0): 16 cases of
  a corrupted write and, once its B is back, a read of the granule on every port (every fourth
  case writes the granule twice first, every fourth reads the previous case's granule too; the
  device model's CRC alert delay alternates between its latest value and the standard's range).
  Checks: every read beat; the tracker saw held-read candidates and re-issued reads, no open
  failure; one CRC pulse per case; ``CRC_WIN_FIRST`` = ``CRC_WIN_LAST`` = the case's granule
  address; ``WRITE_CRC`` correctable; issue running.
* ``wr_crc_race``, both configurations, CA parity on, ZQCS every 500 and controller updates every
  700 cycles, ``REF_CTRL`` postponement 1 and no pull-in (with the reset limits the refresh unit
  pulls REFs in during the idle drains and postpones them under the retries, so no REF would
  meet a pulse), ``CRC_CTRL.RETRY_MAX`` 15 (so that a re-sent write failing again does not end the
  test at the limit): (1) six corrupted writes each followed by a parity error 1 to 3 commands
  later (``ALERT_CNT.PARITY`` + 6); (2) random traffic of every port with errors in 3 % of the
  write bursts and 24 PHY update requests: at least one CRC pulse raced by a ZQCS, one by a
  controller-update request and one by a PHY-update acknowledge (the event from 32 cycles before
  the pulse's fall to 160 after it, inside the retry sequence); a kind the random traffic left
  without a race is then aimed with the controller idle (a ZQCS or controller update from its
  measured period, a corrupted write timed so that its pulse falls 24 to 96 cycles before the
  next request, up to 8 tries; a PHY update requested as a pulse falls, up to 4 tries), else the
  race did not happen and the test fails; (2b) corrupted single writes, each armed only after the CRC pulse and the retry
  of the one before (an error armed during a retry would fall on the re-sent write) and sent 20
  to 60 cycles after that retry, for 2.5 tREFI and on until a REF has come near a pulse (4 tREFI
  at most): at least one CRC pulse raced by a REF; the
  device model's rules ``ctrlupd_idle`` and ``phyupd_idle`` (no command while a DFI update is
  requested or acknowledged) hold throughout; (3) eight corrupted single writes with
  ``PD_IDLE`` 2 to 23: a CRC pulse raced by a CKE fall; (4) six corrupted writes each followed 0
  to 20 cycles after its B by a quiesce request, accepted or denied within 20,000 cycles. Every
  written granule is read back; no ``fault_ue``, no open failure, issue running, every port
  drained within its bound (a hang fails).
* ``cam_mix`` with ``+DV_WR_CRC=1 +DV_CRC_RETRY=14`` in ``vision_main``: DQ utilization of the data
  UIs with the retry on (retained slots cost write-buffer space) against the 70 % target, beside
  the CRC-off figure.
* Cover points: ``cg_crc_wr`` (CRC on and off, write start on each DFI phase, writes 5 nCK apart),
  ``cg_crc_alert`` (short, long, overlapped pulses), ``cg_crc_retry`` (a retry of one write, of
  several, of the window's maximum ``ceil(Wc * R / 5)`` writes of one stream, the retry limit
  reached), ``cg_crc_hold`` (a held read, its re-issue); bins the runs do not reach are in
  ``dv/cov/known_miss.txt``.

Last run, ``dashcam_lite``, seed 1, simulator built without line coverage at -O0: ``wr_crc``,
``wr_crc_persist``, ``wr_crc_rd_hold`` and ``wr_crc_inject`` on this revision's RTL (the
figures below; ``wr_crc`` there checked 2,441 bursts, retries of 1 to 3 writes, one held and
re-issued read); ``wr_crc_race`` and the planted faults on the retry's first RTL, before its
retention FIFO's leave condition became "age above the window":

* ``wr_crc`` passes (11,000 checks; first RTL): 2,438 write bursts CRC-checked, 9 corrupted by the PHY, 9
  mismatches, 9 CRC pulses, ``ALERT_CNT.CRC`` 9, 9 sequences (``FAULT_CNT[WRITE_CRC]``) and 9
  retries, every failed burst repaired (re-sent with its data), retries of 1 or 2 writes; the
  dense stream's retry re-sent 1 write against the 6 of a full window of one stream.
* ``wr_crc_persist`` passes (88 checks): the write sent 4 times (``RETRY_MAX`` 2), each answered
  by a CRC pulse, then ``fault_ue`` within the bound, ``CRC_STATUS.UE`` + 1, issue stopped, the
  device model holding the last received data; init recovers.
* ``wr_crc_rd_hold`` passes (251 checks): 16 failed bursts, all repaired; 28 reads of failed
  bursts reached the DRAM before the repair (held) and 16 were re-issued after it; no ECC error;
  ``CRC_WIN_FIRST`` = ``CRC_WIN_LAST`` = the case's granule every time.
* ``wr_crc_race`` failed on that RTL (commands of the retry sequence during DFI updates, no REF
  raced in (2b), a bank command during a replay in (3)); on this revision it passes in both
  configurations in the CI run (seed 1).
* ``wr_crc_inject`` (retention off) still passes (79 checks) with the retry's RTL.
* Planted faults (``dv/mutants/mutants.txt`` m31 to m33), each on a copy of the tree: the CRC over
  the transposed frame fails ``wr_crc_rate`` (rule ``wr_crc`` on every write); the replay ending
  one entry early fails the unit bench ``safety_alert`` (cycle watchdog); a zero retention window
  (slots released right after issue, nothing retained) fails ``wr_crc`` (reads answered SLVERR,
  failed bursts never re-sent) and ``wr_crc_persist`` (no retry, no uncorrectable fault).
* Cover points hit by these runs: ``cg_crc_retry`` one, several, limit reached; ``cg_crc_hold``
  held, re-issued; not hit: the window's maximum (``dv/cov/known_miss.txt``).

In ``vision_main`` the retry tests run in the CI list (README, measured results); ``cam_mix``
with ``+DV_WR_CRC=1 +DV_CRC_RETRY=14`` and its DQ utilization are not measured.

Address firewall
----------------

Written from the port specification ("Firewall"), the register map ("Address firewall") and the
safety monitor's fault table (class ``FIREWALL``); the register layout is typed into the firmware
model's helpers (``elb_firewall_fw``) from the register map, not taken from the design's
generated tables.

* ``firewall``, both configurations. Reset state: ``FW_CTRL`` (no lock, correctable kind, the
  configuration's region count, ``FAULT_CLASS`` bit 12), every region (region 0 enabled with every
  permission) and the empty log. Directed cases, one burst at a time on an idle controller: read
  and write permission, secure-only regions against AxPROT[1], disabled regions, ``LIMIT`` below
  ``BASE``, region 0 disabled (deny by default, region 0 logged), a region nested in another, the
  first and last granule of a region and the granules beside it, WRAP from inside a granule (its
  start granule visited twice: two violations), FIXED, narrow unaligned INCR over three
  granules, exclusive reads and writes, a region over the end of the capacity (decode errors there,
  no violation). Each denial: ``FW_FIRST`` and ``FW_LAST`` (address of the first beat of the first
  and last denied access, port, ID, direction, AxPROT, region), ``FW_CNT`` and
  ``FAULT_CNT[FIREWALL]`` one per access, ``FAULT_STATUS``, ``irq``, and the class output no
  earlier than the cause and no later than the detection bound (6 cycles from the AR handshake or
  from the last W handshake of a one-granule write) plus the reporting latency of 3; with
  ``FW_CTRL.FAULT_UE`` the output is ``fault_ue``, and a change of the kind with the status set
  moves the level. Random rounds: a random table (regions disabled, adjacent, overlapping or
  anywhere in a 24-page window, random permissions and secure bits; region 0 open, narrowed or
  disabled), 60 random bursts per port (every type, narrow, unaligned, random AxPROT) under R
  and B backpressure; ``FW_CNT`` equal to the model's count, ``FAULT_CNT`` between half of it and
  all of it (a port's read and write in one cycle are one event), the first record one of the
  denials whose address handshake precedes every denied burst's response, the last one of those
  whose response follows every denied burst's address handshake; the last round at the end of
  the capacity. Then the table opened again: nothing denied.
* ``firewall_lock``, both configurations: a region lock set together with new permissions (the
  write takes effect), rewrites of the locked region ignored and counted, other regions still
  written; the global lock (set with the uncorrectable kind), rewrites of every region and of
  ``FW_CTRL`` ignored and counted, ``FW_LOCK_CNT`` kept by ``CNT_CTRL.CLEAR``, the log clear
  still working; region 0's ``BASE`` and ``LIMIT`` and the registers beyond the configuration's
  regions read 0 and ignore writes; the core reset restores every register and the count, and
  the table can be programmed and locked again. After every step the registers against the
  mirror and probe traffic on every port (a read and a write per page, secure and non-secure).
* Every other test runs with the table in its reset state, with every burst decided by the
  model (all allowed).
* Not reachable with legal AXI bursts: a burst whose granules are decided by different regions
  (regions are on 4 KB boundaries and no legal burst crosses one), so ``cg_fw_burst``'s bins
  ``several`` and ``mixed`` stay empty; the nearest cases, bursts at a region's first and last
  granule and beside them, are directed. A burst decided in part by an old and in part by a new
  table (a table change while the burst is split) is not tested: the tests change the table
  only with the ports idle, as the register map asks of software.

Last run, with the firewall design merged (not yet on the main line): ``firewall`` passes in both
configurations on seeds 1 and 2 (``dashcam_lite`` also seed 3), ``firewall_lock`` in both on
seed 1 (``dashcam_lite`` also seed 2); ``port_fw`` passes seeds 1 to 4 and fails, as it must,
with the region compare's upper or lower bound made strict; the ``dashcam_lite`` CI list passes
with only its listed known failure; of the ``vision_main`` list ``smoke``,
``single_port_random``, ``all_ports_random``, ``reset_traffic``, ``random_init``,
``raw_cross_port``, ``ecc_error``, ``partial_write``, ``excl_access``, ``decode_error``,
``read_timeout``, ``apb_regs``, ``fault_inject``, ``fault_detect``, ``counters`` and
``bist_fail`` were run and pass, the others were not run. ``make coverage`` was not run, so the
firewall cover points have no counts yet.

Activation counting against row hammer
--------------------------------------

Written from ``doc/units/rhm.rst`` (tracker, guarantee, victim refresh, extra REF, windows,
registers), the bank machines' "Victim refresh" and the refresh unit's "Extra REF", and the
register map ("Activation counting"). The device model counts ACTs per row per window and checks
the guarantee at every ACT (``dv/models/README.rst``, "Activation counting", rule
``row_hammer``): the testbench top announces every victim ACT (``row_issue`` with ``vic`` = 1)
and every extra REF (``xref_done``) to it before they reach the pins, so that every other ACT
counts as an event at the ACT itself and the REFs of the periodic schedule are told from the
extra ones (rules ``refresh_interval``, ``refresh_burst``, ``refresh_periodic``: at most 8
postponed with a pull-in credit of at most 8, at most 16 REFs within 2 x tREFI, and the periodic
REFs still owed never replaced by extra REFs). The unit testbench ``rhm`` checks the tracker
against its own model (``dv/unit/rhm/tb_rhm_pkg.sv``), with the registered outputs
(``vic_req_o``, ``vic_row_o``, the queue count, ``RHM_STATUS.ALARM``, the interrupt) compared
with the model's state at the end of the cycle before: the first victim request in issue + 4, the
next row or the drop and the pop in the cycle after ``vic_done``.

* ``row_hammer``, both configurations. Port 0 hammers two aggressor rows of one bank (reads that
  alternate between the rows, at most two outstanding: a row conflict at every read) while the
  other ports run random bursts in another window. Three phases after a counter clear each:
  victim refresh with blast radius 1 on two interior rows; victim refresh with blast radius 2 on
  rows 0, 1 and the last two rows (victims clipped at the array's ends, rows 0 and the last
  victims of their neighbours; a wrapped victim row would be no victim of the phase's rows);
  extra REF on the last rank.
  Threshold 32 (16 in REF mode), window 4 tREFI. Checks per phase
  (``elb_test_rh_base::phase_check``): the device model's guarantee check at every ACT, with at
  least one check made and an aggressor past the bound in a window (so the check could fail);
  victim mode: every victim activation a victim of a row of the phase (within the blast radius,
  inside the array), none used by a column command, ``RHM_VIC_CNT`` equal to those activations
  and at most 2B pairs per run (runs: triggers less merged ones); rows opened for a request and
  closed without their column command counted and printed (by a PRE before a victim ACT, by a
  PREA or an alert, by a PRE before another ACT; no rule forbids them); REF
  mode: ``RHM_XREF_CNT`` at least one and at most one per run, the device's REFs equal to
  ``REF_CNT`` plus ``RHM_XREF_CNT`` on every rank, no victim pair, the refresh rules above;
  ``RHM_STATUS.ALARM``, ``irq``, ``RHM_LAST_*`` one of the phase's rows, ``RHM_ACT_CNT`` of every
  bank of the hammered rank equal to the device's counted ACTs of that bank in the last window;
  the window ends ``RHM_WINDOW`` tREFI apart; every beat by the scoreboard, every victim ACT and
  PRE by the timing checker.
* ``row_hammer_many``, both configurations: K + 3 aggressor rows in one bank (two heavy, K + 1
  light in turn), so that light rows replace one another and the spillover count rises; the
  guarantee still holds at every ACT and the heavy rows pass the bound without mitigation; the
  checks of ``phase_check``.
* ``row_hammer_race``, both configurations, CA parity on, victim refresh, blast radius 2,
  threshold 8: a victim request up while a refresh of its rank is due, whichever came first
  (postponement limit 1, no idle pull-in; the pending refresh holds the victim ACT; when the
  hammer leaves no such race, two fresh rows get 7 ACTs each after a window end and the
  triggering eighth 60 to 120 cycles before the predicted interval expiry, up to 4 tries); victim ACTs between the read and the merged write of read-modify-writes of
  the aggressor rows, with every stored code word clean at the end; ALERT_n falling during a
  victim request (a parity error on the next command once a victim request is up), replayed with
  ``CA_PAR_CE``. Each race counted at least once; the guarantee and ``phase_check`` as above
  (``RHM_VIC_CNT`` may exceed the device's victim activations by the victim rows a replay closed,
  and the pairs per run by those of the requests a replay's end restarted).
* ``cam_mix`` with ``PLUSARGS=+DV_RH=0`` (or ``1``): the camera mix with activation counting on at
  the register reset threshold and window; prints the triggers, victim pairs, extra REFs and the
  mitigation's row-slot cycles in the window beside DQ utilization (target 70 %).
* Every other test runs with activation counting off (``RHM_CTRL.EN`` reset 0).
* Cover points (``elb_cov_rhm``): a trigger in each mode; the update case of each ACT event
  (counted, a free entry, a replacement, a spillover increment; from the testbench's own
  update of the events, ``elb_ref_mg``); victim rows shown with blast radius 1 and 2; triggers of
  row 0, of an interior row and of the last row (victims clipped at the array's ends); victim
  rows shown that are row 0, an interior row and the last row (``cp_vic_row``); the three races
  above.
* Not covered at the top level: saturation of the 21-bit counts (a window of more than two
  million ACTs of one bank); the rule-3 moves of queued entries (unit testbench only).

Last run, this revision:

* ``make utest UTEST=rhm SEED=1``: 352,082 checks pass, 19 fail, all in the phase with CA parity
  on and all "vic_row changed before its done": the restart at a replay's end shows two cycles
  after ``replay_active_i`` falls, and the bench's bank model may take the victim row in the
  first cycle after the fall (``dv/unit/known_fail.txt``); the hold of ALERT_WINDOW + 4 cycles
  after the last ``vic_done`` and every other phase pass.
* ``dashcam_lite`` seed 1: ``row_hammer`` passes (60,491 checks; 33, 153 and 62 triggers per
  phase, no guarantee check above the bound), ``row_hammer_many`` passes (210 triggers, 420
  victim pairs), ``row_hammer_race`` passes (1 stretch of a victim request up while a refresh
  was due, 448 victim ACTs inside read-modify-writes, 3 of 3 alerts during a victim request, no
  guarantee check above the bound); ``smoke`` and ``refresh`` pass.
* ``vision_main``: the three tests run in the CI list, ``row_hammer_race`` a listed known failure
  (``dv/tests/known_fail.txt``; README, known issues). ``cam_mix +DV_RH`` was not run; the device
  model's self-test ``mem_selftest`` is not in CI (README, known issues).

Races of the requirements
-------------------------

Each race has a bin of ``cg_race`` (``dv/cov/elb_cov_race.svh``), detected in the testbench by
its definition from DUT unit-boundary events (issued column commands with their source and
granule, pool insertions, decoder outputs, maintenance requests) and DFI events (REF per rank,
``dfi_alert_n``); a granule is named by its DRAM address (rank, bank group, bank, row, granule
column).

========================================================  =====================================
race and its bin                                          definition; tests
========================================================  =====================================
A refresh deadline landing mid read-modify-write on the   a REF to a rank while a granule of
same bank (``ref_mid_rmw``)                               that rank has had its
                                                          read-modify-write read column command
                                                          issued and no write column command
                                                          since; ``refresh_rmw`` (partial
                                                          writes keep one bank busy, urgent
                                                          refreshes; stored words clean)
ALERT_n arriving during back-to-back column commands      the first low core cycle of
(``alert_b2b``)                                           ``dfi_alert_n`` comes at most
                                                          ceil(tCCD_L / ratio) core cycles
                                                          after a column command that followed
                                                          the one before it by at most as
                                                          many; ``alert_b2b`` (replayed order
                                                          from the DFI log),
                                                          ``ca_parity_replay``
A cross-port read-after-write while the write sits in     a read granule of one port enters the
the buffer (``raw_xport_buf``)                            read pool while a write of another
                                                          port to that granule is in the write
                                                          pool (inserted, its write column
                                                          command not issued);
                                                          ``raw_cross_port`` (read right after
                                                          the B; racing reads accept either
                                                          value), ``all_ports_random``
Self-refresh requested while R is backpressured           the power unit raises an SRE request
(``sr_r_backpressure``)                                   to the command scheduler while some
                                                          port's R channel holds RVALID high
                                                          and RREADY low;
                                                          ``sr_r_backpressure`` (quiesce with
                                                          self-refresh and idle-timer
                                                          self-refresh, every R channel
                                                          stalled)
An uncorrectable read inside a read-modify-write, which   the read of a read-modify-write
must never write back clean ECC (``ue_in_rmw``)           (source RMW) leaves the ECC decoder
                                                          uncorrectable; ``rmw_ue`` (double-bit
                                                          errors planted before the partial
                                                          write and between its pool insertion
                                                          and its read; the stored word is the
                                                          poison pattern on every beat, by the
                                                          testbench's own SECDED)
========================================================  =====================================

Performance figures
-------------------

Each figure is printed by the test with the make target that measured it; a missed target is
printed as ``MISS`` with the figure and the target, and the test fails with the error
``performance target missed: <figure>`` (the one-port streaming figure, which the port bound
keeps below 90 %, is a listed known failure naming that error).

====================================================  =======================  ==============
figure                                                target                   test
====================================================  =======================  ==============
DFI read-slot use, one port streaming 256 B reads     at least 90 % (above     ``stream_rd``
                                                      the port bound of
                                                      62.5 %)
DFI read-slot use, two ports streaming                90 % (scheduler figure)  ``stream_rd``
First-beat latency beyond tRCD + CL, idle bank        at most 16 core cycles   ``idle_read_latency``
DQ utilization, camera mix (``vision_main``)          at least 70 %            ``cam_mix``
Display worst read latency, five ports saturating     at most 250 core cycles  ``display_latency``
Display worst latency, partial writes in background   at most 250 core cycles  ``display_latency_pw``
Display worst latency, background on its banks        at most 250 core cycles  ``display_latency_bank``
====================================================  =======================  ==============

Unit testbenches
----------------

The hardest units have testbenches of their own in ``dv/unit/<name>/`` (``make utest
UTEST=<name> SEED=<n>``), each with an independent model written from the unit specification;
``dv/unit/unit_tests.txt`` is their CI list and ``dv/unit/unit_tests_long.txt`` holds further
seeds (``make regress-long``).

================  ===================================================================
Formal proofs
-------------

``make formal`` proves the properties below with SymbiYosys by k-induction (``mode prove``), one
harness per folder of ``dv/formal/`` (a ``.sby`` file and a harness module ``fv_<name>``), two
proofs at a time (``NPROC``). It prints one line per proof (name, result, time) and fails on
any proof that is not PASS: a failed or undecided induction, a tool error, a missing tool and a
time-out all fail it. Each property is written once, as a clocked assertion of one expression at
the end of the module (the form Yosys proves), so the same assertion runs in every Verilator
test that has the module. A harness drives free inputs, assumes reset in the first cycle and the
module's input rules, and adds only what the induction needs (invariants it asserts in every
cycle, hierarchical to the module's state). Modules of ``rtl/common`` are read with their whole
assertion section; the credit and tFAW properties of ``elb_dbuf_wslot``, ``elb_dbuf_rob`` and
``elb_cmd_rank_timing`` sit in a section of their own that the harness reads with ``FORMAL``
and ``SYNTHESIS`` defined.

=====================  =============================================================================
proof                  module, parameters, properties
=====================  =============================================================================
``arb_rr``             ``elb_arb_rr``, N = 5: grant one-hot or zero, only to a requester,
                       work-conserving; no starvation: a requester that keeps requesting is granted
                       within N - 1 grants accepted by others (a wait counter per requester, proved
                       with the bound on the pointer distance)
``arb_wrr``            ``elb_arb_wrr``, N = 3, 2-bit weights changing at any time: as above, with
                       the bound (N - 1) x (2^WEIGHT_W - 1); turn holder at the pointer, turn length
                       below the largest weight
``age_matrix``         ``elb_age_matrix``, N = 4, two queries: strict total order of the valid
                       entries (irreflexive, antisymmetric and total, transitive both as triples and
                       as "the older has fewer older entries"), each query's result one-hot, found
                       when its mask has a valid entry, and older than every other valid entry of
                       the mask; the harness checks the order of one arbitrary pair against its
                       allocation order
``fifo_sync``          ``elb_fifo_sync``, DEPTH = 3, registered and fall-through: count within
                       0..DEPTH, pointers agree with the count, no write when full, no read when
                       empty, output valid held and payload stable until taken, data order of a
                       tracked word (the first stored while none is tracked, followed to the output)
``fifo_async``         ``elb_fifo_async``, DEPTH = 4, two synchronizer stages, write stop
                       asynchronous (``WR_STOP_ASYNC`` = 1), with ``elb_sync_bit`` and
                       ``elb_rst_sync``: the two clocks are free inputs of a multiclock proof (any
                       ratio and phase), resets at any time; Gray pointers change one bit per edge,
                       occupancy within DEPTH on each side, no write when full, no read when empty,
                       read valid and data held until taken, synchronizer delay, reset release order
``fifo_async_direct``  the same proof with the write stop synchronous to the write clock
                       (``WR_STOP_ASYNC`` = 0)
``dbuf_wslot``         ``elb_dbuf_wslot``, 3 ports, 4 slots, quotas changing at any time: each
                       port's slot count stays within 0..NS, is never decremented below zero and
                       equals the busy slots it owns (a credit is taken by one grant and returned by
                       one free); grants only below the quota and of a free slot
``dbuf_rob``           ``elb_dbuf_rob``, reduced configuration (4 entries): the reservation count
                       (reservations minus frees) stays within 0..N, equals the reserved entries and
                       agrees with ``alloc_ready_o``; a reservation takes a free entry, a free
                       returns a reserved one (each credit returned exactly once); entries of the
                       output pipeline are reserved, issued, not yet sent and distinct
``cmd_faw``            ``elb_cmd_rank_timing``, ``vision_main`` (two ranks): a free ACT request is
                       picked only when ``act_ok_o`` allows it and reaches the grant input one cycle
                       later; every ACT comes at least max(tFAW, 1) cycles after the fourth latest
                       ACT of its rank (no tFAW window holds five). tFAW is constant after reset and
                       at most 15 core cycles (the shipped configurations program 9 and 14)
``arb_min_bw``         ``elb_arb_min_bw``: a regulated transfer only with a token, token count
                       within the bucket depth, an inactive regulator holds nothing, accumulator
                       below the window, tokens move by one per cycle
=====================  =============================================================================

Result of the CI run: README, verification status.

Planted faults
--------------

``make mutants`` checks that the tests find real faults. ``dv/mutants/mutants.txt`` is a table of
deliberate one-line RTL faults (30 drawn, 5 planted by hand): per row the file, line, old text, new
text, the fault kind, the test that must catch it and the expected result (killed). The lines are
drawn once by
``dv/mutants/gen_mutants.py`` (the seed and the exact ``shuf`` commands are in the table's
header): it lists the logic lines of ``rtl/<unit>/*.sv`` (not ``rtl/pkg`` and not the generated
register package; no comments, declarations, assertion code, reset conditions or elaboration
checks) that hold an operator or constant of its fault list, splits them into control lines
(if and case conditions, reset values, lines naming a handshake, enable, state, counter or
pointer signal) and datapath lines (the rest), and draws 15 from each with ``shuf`` and a fixed
random source. Run on another tree with the same seed it draws again from that tree and writes
the old text as it stands there.

``dv/mutants/run_mutants.py`` finds each row's line by its old text: the recorded line number is
a hint (the line as drawn), and the row's line is the one whose text is the old text within 150
lines of it; where the old text occurs more than once in its file, the row's context (the text of
one of the two lines directly above) picks the line. Not exactly one such line makes the row an
error, so edits elsewhere in a file leave the table valid and a moved or changed line is never
guessed.

The runner uses one scheme, stated in the table's header: shared builds with a run-time select.
It groups the rows by the binary of their test (a unit testbench, or the top-level simulator of a
configuration). Each group gets one copy of ``rtl/``, ``dv/``, ``lint/`` and the Makefile under
``build/<user>/mutants/<binary>/shared/``, never the tree itself, and one build, in which every
fault of the table is compiled in behind its own select: on the fault's line, the expression that
holds it (the right-hand side of the assignment, the if or case condition, the port connection; a
statement over several lines is joined onto its first line, a fault on a continuation line
included, and the other lines are left empty) becomes ``((elb_mut_pkg::sel == K) ? (new) :
(old))``, with ``K`` the row's number, set by the plusarg ``+ELB_MUT=K``
(``dv/mutants/elb_mut_pkg.sv`` and the plusarg read in the testbench top exist in the copies
only). Each binary is built once and each row is one run. With the select at 0 the copy is the
tree: each test of the table also runs on its copy with ``+ELB_MUT=0`` and must pass there, else
its rows are error rows. A fault outside such an expression gets a copy and a build of its own
with the line replaced by its new text: in this table only m28, a parameter value, in a build of
the small ``ecc_scrub`` testbench. A copy is reused by a later invocation
while its faults, its build flags and the sources its binary reads are unchanged (a top-level
simulator reads no file of ``dv/unit/``, a unit testbench only its own folder there).

The copies are built without line coverage and without C++ optimization (``-O0``: their tests
are short, the compile is the cost). The runner's ``NPROC`` jobs are worker threads: every build
is queued at once, the top-level simulator first (the longest build); as a build ends, its runs
go ahead of the builds still waiting, so rows run while other binaries build; a build gets one
compiler job while other builds are left. The CPU time of each build, run and proof (the process
and the children it waited for) is printed with its wall time, and the summary gives the totals.
A row is killed when the test fails by its own checks (exit status, assertion, scoreboard or
checker error, the testbench's cycle watchdog, no passing summary line); a build error or a
wall-clock time-out (one hour per build, 15 minutes per run) is an error row, never a kill. The
rows of a top-level test run after its run without the fault, with the testbench's cycle watchdog
(``+WATCHDOG``) at four times that run's core cycles plus 10,000, at most the test's own: a fault
that makes the same stimulus take longer fails as a hang without simulating up to the test's own
bound (in this table m01, m06, m20 and m24 end so).

A row whose test is ``eqy:<harness>`` is shown equivalent by eqy instead: the harness
``dv/mutants/eqy/<harness>.sv`` puts the line's module, in ``dashcam_lite``, with every port at its
boundary (its ``eqy-files`` comment lists the RTL it reads); eqy reads it once with the tree's
file and once with a copy holding the fault, and the row passes only when eqy proves the two
designs equivalent. Each side is flattened, its asynchronous resets made synchronous
(``async2sync``), its memories mapped to registers (``memory_map``) and checked (``check -assert``:
no undriven or multiply driven net), and its private net names made distinct per side. Only the
harness ports and the registers (named ``*_q``, memory words included) are matched: the proof is a
register correspondence, each partition the logic cone of one output or one register's next state
between matched registers and inputs, proved by k-induction (strategy ``sby``, engine ``smtbmc``
with yices, depth 5). A fault eqy finds a difference for, or a partition left unproved, fails the
target like a survivor.

The target prints mutant, result, wall and CPU time and test per row, the builds and baseline
runs with their times, and a summary, and fails on an error row, on a survivor that is not waived,
on a fault not proved equivalent and on more than two waivers (a waiver gives its reason in the
row's note). The test of a row is a unit testbench where one covers the line's file, else a
top-level test of ``dashcam_lite``, which is also taken where it is the cheaper of the two (m03:
the ``dashcam_lite`` copy is built for other rows anyway, and no other row needs the ``bank``
testbench); a row drawn on a new tree has the test ``auto``, and
``run_mutants.py --fill`` tries, in rounds, the unit testbenches that compile the file (for a
common cell, those whose units instantiate it) and then a short list of ``dashcam_lite`` tests of
the unit, and records the first that kills.

Table (seed 20261219; the result of the CI run: README, verification status): two rows proved
equivalent by eqy (m21: the default of ``row_pre_d`` in ``elb_cmd_gnt``, which both branches
below it overwrite field by field; m30: the held-word default of ``elb_dfi_wr`` above the hold
positions, never valid there), two waived, each with its reason in the table: m25 (the second
word of a one-beat R entry, never shown at the AXI outputs: equivalent only behind the R async
FIFO, out of eqy's reach) and m28 (the scrubber's in-flight FIFO made fall-through, different only
for a scrub result in its read's own transfer cycle, which the scrub port excludes). Each row
names its test: 11 rows run on unit testbenches, 22 on ``dashcam_lite`` top-level tests (where no
unit testbench compiles the line, where the top-level test spares a unit testbench's copy, and
m17, whose line the unit testbenches do not drive: they tie the parity inversion to 0).
m26 (the command scheduler's bound after an RDA or WRA in the tRAS lockout, shortened to one cycle
of tRP) is killed by the ``cmd_sched`` testbench only: at the top level the bank machines' own
auto-precharge bound covers it, as every source of REF, ZQCS, MRS and self-refresh entry waits for
``rank_closed_o`` (or sends a PREA, which the fault does not touch) and the replayed commands bypass
the command scheduler; ``ap_lockout_maint``, which makes that bound the binding one, passes with the
fault. Unit testbench checks made for rows: ``port_arb`` checks the interference interrupt level
with ``IRQ_EN`` off and on (m08), ``init_train`` checks that ``TRAIN_EYE`` of the lanes at or above
the configuration's lane count reads 0 in every cycle (the line of m29), ``safety_alert`` runs the
retry and limit with ``RETRY_MAX`` = 1 (m02, m15).

``make mutants`` runs in CI (``.ci/run``, the part after formal); its time: README, "CI time".

Checks of the eqy rows by hand, on the ``elb_dfi_wr`` harness: as one partition over the whole
design with every name matched and strategy ``sat``, the harness reports both ``crc_inj_made_o``
inverted and ``hold_q`` inverted equivalent. Those proofs are vacuous: that strategy of the
installed eqy runs ``sat`` with undefined initial values (``-set-init-undef``) and defined values of
formal cells (``-set-def-formal``) on a gate whose registers it has made any-init cells, and the two
together have no model (a ``sat`` run of such a partition over two steps without the assertions
finds none; either option alone finds one), so every partition holding a register is "proved". With
the scheme above, ``crc_inj_made_o`` inverted is NOT-EQUIVALENT (partitions ``crc_inj_made_o`` and
``u_dut.inj_made_q`` not equivalent; 99 s wall through the runner's ``prove``), ``hold_q`` inverted
is NOT-EQUIVALENT (partitions of ``dfi_wrdata``, ``dfi_wrdata_mask`` and ``u_dut.hold_q`` not
equivalent, 101 s wall), and m21 (195 partitions, 169 s wall) and m30 (93 partitions, 107 s wall)
are proved (the runner of ``make mutants`` with its row selection, ``run_mutants.py --only m21
m30``). A fault whose difference needs state that no register name matches, beyond the induction
depth, is reported not equivalent, never equivalent.

Known failures
--------------

``dv/tests/known_fail.txt`` lists the tests of the CI list that fail now, each with its reason;
the regression runs them and reports them as ``XFAIL`` without failing the list. The README's
known-issues list carries the same tests with their reasons.

Coverage collection
-------------------

Every simulator and unit testbench is built with Verilator's ``--coverage-line`` and
``--coverage-user`` (``dv/cov/coverage.vlt`` keeps the testbench's own code out of the line
points; its covergroups count), so the CI runs are the coverage runs: each top-level run writes
``coverage.dat`` in its run folder, each unit run ``build/<user>/unit/<name>/coverage_<seed>.dat``.
``make coverage``, after ``make regress``, merges the data files of every run of both CI lists
(``verilator_coverage --write``, ``build/<user>/cov/merged.dat``) and prints the report of
``dv/cov/cov_report.py`` (also in ``build/<user>/cov/report.txt``). A run of the lists without its
data file, a data file without line points or covergroup bins, a stale exclusion or an unlisted
missed bin fails the target.

Code coverage of ``rtl/``. Verilator has no branch coverage of its own: its line coverage puts a
point on each block of statements, on each arm of an ``if``/``else`` (an implicit ``else``
included) and on each ``case`` item (``default`` included). Here a *line* is a source line
covered by such a point, hit when one of its points was hit; a *branch* is an ``if``/``else``
arm or a ``case`` item, hit when its point was. The conditional operator, expressions and
toggles are not measured. Points of every configuration, instance and parameter set that share
a source location are one point, so a line is hit when either configuration or a unit
testbench ran it; a generate branch elaborated in neither shipped configuration has no points
and does not count. The report gives lines and branches per unit (``rtl/<unit>``) and for the
whole design, and fails below 90 % of the lines or of the branches of the whole, naming every
unit below 90 %. The uncovered lines and branches of each file are written to
``build/<user>/cov/uncovered.txt``.

Exclusions are in ``dv/cov/exclusions.txt``, one per line: ``<file>:<first>[-<last>] <reason>``.
Only assertion code, unreachable defaults and configuration-dependent code never elaborated in
either shipped configuration may be excluded, each with its reason; nothing is excluded to reach
a threshold.

Cover points: every bin of every cover point and cross is either hit in the CI runs or listed
in ``dv/cov/known_miss.txt`` (``<cover point or cross> <bin> <reason>``, the names as the report
prints them); a listed bin that is hit is reported as stale.

=============  =================================================================================
covergroup     points and crosses
=============  =================================================================================
``cg_req``     AXI request: direction, burst type (FIXED, INCR, WRAP), size, length class,
               exclusive, narrow, unaligned; crosses direction x burst, burst x size, burst x
               length, direction x exclusive
``cg_resp``    AXI response code (OKAY, EXOKAY, SLVERR) x direction
``cg_cmd``     DRAM command (ACT, PRE, PREA, RD, RDA, WR, WRA, REF, MRS, ZQCL, ZQCS) x state of
               its bank (idle, active), decoded from DFI
``cg_pair``    consecutive bank commands (ACT, PRE, RD, WR) x relation (same bank, same bank
               group, other bank group, other rank)
``cg_trans``   bank state transitions (from state, command, to state: the legal ones only)
``cg_pair_``   previous and next bank command of each rank and bank group (ACT, PRE, RD, WR x
``rbg``        ACT, PRE, RD, WR x rank x bank group)
``cg_qos``     QoS class of every request the arbiter inserts (low, normal, high, regulated) x
               direction
``cg_grp``     grouping-cap hits
``cg_ecc``     ECC outcome of every read granule out of the decoder (clean, corrected,
               uncorrectable)
``cg_rmw_wr``  write granules inserted into the write pool: partial (read-modify-write) or full
``cg_rmw_``    read-modify-write merges: merged, or poisoned (uncorrectable read inside a
``merge``      read-modify-write, or a parity error on the slot)
``cg_wb``      corrected lines for write-back: inserted into the write pool, dropped at the
               insertion (a newer write), not captured (holder busy)
``cg_scrub``   scrubber passes completed: the first, and further wraps
``cg_fw_``     every granule access the firewall model decides: deciding region, port, secure or
``gran``       non-secure, read or write, allowed or denied, where in its region (first page,
               last page, a one-page region, inside); crosses region x verdict, region x
               direction, port x verdict, security x verdict, direction x verdict, direction x
               security x verdict, position x verdict
``cg_fw_``     per burst: regions deciding its accesses (one, several) and verdicts (uniform,
``burst``      mixed); several and mixed cannot be hit by a legal burst (regions are on 4 KB
               boundaries, which no legal AXI burst crosses) under an unchanged table
``cg_pair_``   back-to-back commands of one rank: every ordered pair of ACT, PRE (PRE or PREA),
``rank``       RD, RDA, WR, WRA, REF, ZQCS and MRS (ZQCL and self-refresh entry end a sequence)
``cg_race``    the five races of the requirements ("Races of the requirements")
``cg_fault``   fault class at the fault outputs x output (``fault_ce``, ``fault_ue``) and x
               interrupt (sampled one cycle after the outputs, as the interrupt follows them);
               ``cg_det``: the detector of each fault in the fault-detector tests
``cg_crc_wr``  every write burst on DFI (``elb_cov_crc``): CRC on and off x the DFI phase of its
               first ``dfi_wrdata_en`` (0 to 3) and x the distance from the previous write burst
               (4 nCK: BL8 back to back, 5 nCK: 10-UI back to back, more)
``cg_crc_``    every ALERT_n low run on DFI: a CRC pulse alone (short), a CA parity pulse alone
``alert``      (long), a CRC and a parity pulse low in one nCK (overlapped), a glitch, x its
               width (below 6, 6 to 10, 11 to 47, 48 and more nCK)
=============  =================================================================================

Coverage of the CI run: README, verification status.
