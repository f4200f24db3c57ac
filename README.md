# Elbe-DDRC

A six-port AXI4 DDR4 memory controller IP in SystemVerilog for a camera and vision SoC: one 64-bit
DDR4 channel with sideband SECDED ECC (72 bits on DQ), two ranks of sixteen banks, a two-level
scheduler over 96 queued requests, a DFI 1:4 PHY interface, 25.6 GB/s peak at a 400 MHz core clock.

```
 aclk[p]            |                      core_clk (400 MHz)                               | DFI 1:4
 AXI4 p --> elb_port[p] ----> elb_port_arb --> elb_txn_sched --> elb_bank_ctrl --> elb_cmd_sched --> elb_safety --> elb_dfi_if <--> PHY
            async FIFOs,      QoS classes,     64 rd + 32 wr     32 bank           two-stage pick:   replay buffer,  phases, CA parity,
            split, map,       regulators,      pools, candidate  machines,         1 row + 1 col     command mux,    wrdata path,
            firewall, excl    WRR, boost       registers,        registered        per cycle,        watchdogs,      rddata align
            monitor, slots,   elb_intf_mon     grouping, drain   requests, page    rank/BG timing    fault outputs
            ROB                                                  policy
                          <--- elb_dbuf (write data SRAM, return buffers) <--- elb_ecc (SECDED, address folding, RMW merge, write-back, scrubber, error log, boot self-test)
 pclk: APB4 --> elb_regs (register file, shadowed timing, nCK conversion, statistics counters)
 maintenance into elb_cmd_sched: elb_init (power-up, MRS, ZQCL, training), elb_refresh (REF, ZQCS, DFI updates), elb_power (PD, SR, Q-channel)
 elb_rhm (activation counting against row hammer): victim refreshes through elb_bank_ctrl, extra REFs through elb_refresh
```

## Contents

| folder | what |
|---|---|
| `rtl/` | the design: a folder per unit, `pkg/` (configuration struct, structs), `common/` (cells), `top/`; file list `rtl/elb_ddrc.f` |
| `dv/` | testbench: agents, reference model, scoreboard, memory model, tests, unit testbenches, coverage, formal harnesses, planted faults |
| `doc/` | specification (reStructuredText): architecture, units, registers, integration, test plan |
| `syn/` | SDC and crossing constraints, OpenROAD flow settings, unit-by-unit layout, gate-level checks, ASAP7 macro simulation models, elaboration check |
| `lint/` | lint waivers, each with its reason |
| `sw/` | register header (generated from `rtl/regs/elb_regmap.csv`) and a bring-up driver |

## Configurations

| | `vision_main` | `dashcam_lite` |
|---|---|---|
| DRAM | DDR4-3200, x8, 2 ranks, 4 BG x 4 banks | DDR4-1600, x16, 1 rank, 2 BG x 4 banks |
| DQ | 64 data + 8 check | 32 data + 8 check |
| DFI | 1:4 | 1:2 |
| AXI | 6 x 256-bit, 8-bit ID | 2 x 64-bit, 2-bit ID |
| read / write pool | 64 / 32 | 8 / 8 |

Clocks: core 400 MHz, aclk 500 MHz, pclk 100 MHz.

## Build and test

The test command:

    make lint regress coverage elab formal mutants

`.ci/run` installs what it uses (GNU time and ccache among them) and runs it in timed parts:
`make -j lint elab regress-build` (every simulator and unit testbench built beside lint and elab
under one jobserver), then `make regress`, `make coverage`, `make formal` and `make mutants`. Every
simulator and unit testbench is built with Verilator's line and user coverage, so `make coverage`
after `make regress` reads the data of the CI runs. `make mutants` builds one faulted copy per
binary its rows name (unit testbenches and the `dashcam_lite` simulator, without coverage, at -O0),
with every planted fault of the copy behind its own run-time select, so each binary is built once
and each row is one run. Every step's CPU time goes to `build/<user>/cpu_times.txt`. `make elab` needs
`FLOW_HOME` (the OpenROAD flow folder: the ASAP7 Liberty files of the clock gate and the RAM macros
are its black boxes) and fails with a message when it is not set; `.ci/run` checks it first.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both configurations, Verible format check |
| `make test CFG=<cfg> TEST=<test> SEED=<n>` | one top-level test, e.g. `make test CFG=vision_main TEST=cam_mix SEED=3` |
| `make regress-build` | every simulator and unit testbench the CI lists need, in one `make -j` (jobserver) |
| `make regress` | the CI lists: top-level tests `dv/tests/ci_tests.txt` (both configurations, fixed seeds), then unit testbenches `dv/unit/unit_tests.txt` |
| `make regress-long` | further seeds (`dv/tests/long_tests.txt`, `dv/unit/unit_tests_long.txt`) and the device model's self-test; not in CI |
| `make utest UTEST=<name> SEED=<n>` | one unit testbench in `dv/unit/<name>/` |
| `make elab` | Yosys `read_slang` of the whole design per configuration: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs by k-induction of `dv/formal/` (arbiters, age matrix, FIFOs, credit counters, tFAW window, minimum-bandwidth regulator); one line per proof, fails on any proof not PASS |
| `make coverage` | after `make regress`: line and branch coverage of `rtl/` per unit and whole (at least 90 %, exclusions in `dv/cov/exclusions.txt`) and every cover point's bins (misses listed in `dv/cov/known_miss.txt`), from the data files of the CI runs |
| `make mutants` | the planted one-line faults of `dv/mutants/mutants.txt` (30 drawn, 5 planted by hand) (deliberate test bugs, each on a copy of the tree, located by its old text near the recorded line) against their tests, or proved equivalent by eqy (`dv/mutants/eqy/`); fails on an error row or an unwaived survivor |
| `make synth CFG=<cfg>` | ASAP7 synthesis in the stock OpenROAD flow and a setup report at the slow corner before placement |
| `make pnr CFG=<cfg> [PNR_UNITS=<names>]` | layout unit by unit (`syn/pnr_units.txt`) from the synthesized netlist, with port budgets cut per bit from the whole design's timing (`syn/unit_budget.tcl`; a finished layout of an identical unit netlist is kept and timed anew), to a routed layout timed at the slow and the fast corner (setup, hold, recovery, removal at each; port budgets, doc/integration.rst); `syn/pnr_report.py` prints cells, area, utilization, slacks, ports without delays, DRC and unrouted nets per unit and fails on any missing section |
| `make sta CFG=<cfg>` | after `make pnr`: the block assembled from the units' routed netlists and parasitics, timed at both corners with the block's constraints; fails when a unit is not laid out |
| `make gl` (`gl-models`, `gl-xcheck`, `gl-test`) | gate-level checks of the `dashcam_lite` netlist of `make synth` (`GL_NETLIST` overrides it): cell models from Liberty with a self-check of the flops, the netlist flattened onto them, X check from reset in Icarus, `smoke` on the netlist in Verilator (random start: Verilator has no X); not in CI (doc/integration.rst, gate-level checks) |

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, Icarus Verilog,
OpenROAD flow scripts with ASAP7 (see `doc/integration.rst`).

## Features and status

Built and running end to end at the top level in both configurations: port front end (AXI4
slave, async FIFOs with parity and marking of the affected data, burst split, write-slot and
return-buffer reservation, exclusive monitor for every burst the AXI exclusive rules allow, SLVERR
for decode errors, uncorrectable data, read timeouts and lost reads, Q-channel accept hold), an
address firewall in every port (16 / 8 regions on 4 KB boundaries, highest enabled region decides,
read and write permission per port, secure-only regions checked against AxPROT[1], region and
global locks, violation log with first and last record and count, fault class FIREWALL), address
mapper with a recommended DDR4 reset map, port arbiter with QoS classes, minimum-bandwidth
regulators and the interference monitor, transaction scheduler (per-bank candidate and
next-candidate registers that carry their own fields, a three-position pick in registered stages,
pool reads for the granted commands only, source grouping with a cap and the FR-FCFS baseline,
drain runs limited by writes per run and read wait), bank machines (request registers as the
command scheduler's first stage, the next candidate taken in the own column-grant cycle, open,
closed and adaptive page policy, idle-bank close for a timing apply or a power-state request),
command scheduler (order from the candidates' registered keys, one row and one column pick per
core cycle from registers only), DFI interface with ODT per target rank, data buffers, SECDED
datapath with address folding and a two-stage decode, locked read-modify-write of partial writes
(poison on an uncorrectable read), write-back of corrected data through a queue of four, patrol
scrubber with an age limit that raises a waiting scrub read to normal priority, error log (first
and last record, class counts, interrupts) and a boot self-test with a failure injection, refresh
with postponement and pull-in counted from the power-up ZQCL, ZQCS and DFI update windows,
power-down, self-refresh with the DFI low-power handshake and SoC quiesce, safety monitor (fault
status, counters and fault outputs, CA parity replay, one detector per DFI handshake: its
watchdogs, refresh deadline, RAM and async FIFO parity, error injection), register block with
statistics counters and snapshots, init sequencer training every populated rank (write leveling,
read gate, read data eye) against delay taps per rank and lane, selected by the command's chip
select, a CA parity alert during training repeating the step in flight up to the retry count
(refresh windows during training); a maintenance request that times out is held until its grant
(`ABORT`, then `ERROR`), and a second start waits in `STOP` until granted refresh and power
commands are on the pins, then precharges every rank with a bank not closed, before RESET_n
falls (so a start after an uncorrectable stop completes with requests queued, and they issue
after the new init). Every dashcam_lite test, and the vision_main tests of init, training, the
self-test, ZQ calibration and recovery, train at bring-up against seeded delays in the PHY model,
one set per rank; the other vision_main tests boot fast with stored taps and training skipped
(`doc/testplan.rst`, "Bring-up paths").

DDR4 write CRC (`DFI_CTRL.WR_CRC_EN`, off at reset; software sets MR2 A12): CRC-8 per byte lane,
the check-bit lane included, in UI 8 with UI 9 all ones, from a registered XOR tree in the DFI
write path; 10-UI write bursts placed 5 nCK apart on any DFI phase (a per-write slip, not rounded
up to whole core cycles); tWR, tWTR and the write-side turnarounds one core cycle longer with CRC
on; an injection register that inverts the CRC of the next N writes; ALERT_n pulses measured in nCK
and classified by width into glitch (counted, ignored), write CRC and CA parity (`ALERT_CLS`,
`ALERT_CNT`, `ALERT_STATUS`), with fault class `WRITE_CRC`. Write-CRC retry (`CRC_CTRL.RETRY_EN`,
off at reset): every issued write is kept with its write-data slot in a retention FIFO for the CRC
window (`CRC_WINDOW`, reset 24 core cycles, derivation in doc/units/safety.rst); on a write-CRC
alert the sequence re-issues every retained write in its original order with its ACT and writes
MR5 to clear the device's CRC error status; a port read issued behind a retained write to its
granule holds its data until that write is out of the window; a successful retry is a correctable
`WRITE_CRC`, more than `CRC_CTRL.RETRY_MAX` retries an uncorrectable one that stops issue
(`CRC_STATUS`, `CRC_WIN_FIRST`, `CRC_WIN_LAST`). Retained slots stay counted in their port's
write-slot quota and are freed by age alone, so retention delays and never deadlocks the write
path.

Activation counting against row hammer (`RHM_CTRL`, off at reset; doc/units/rhm.rst): per bank a
Misra-Gries table of K rows (8 in `vision_main`, 4 in `dashcam_lite`) with a spillover count,
updated on every issued ACT except the victim refreshes' own, reset every tracking window
(`RHM_WINDOW`, in tREFI); a row reaching `RHM_THRESHOLD` triggers either a victim refresh through
its bank machine (ACT and PRE to rows r +/- 1, and r +/- 2 with blast radius 2, clipped at the
array's ends, all ACT timing met; a row opened for a queued request gets its column command
before the victim refresh closes it) or one extra REF to the rank (no credit against the periodic
schedule, held while the rank's REFs of its current and two previous intervals and the refreshes
it owes leave no room; no REF of any kind while those intervals hold 16, so no 2 x tREFI holds
more than 16); alarm, merge and victim
counters, the last aggressor, an interrupt.

Measured results, with refresh on (tREFI of the timing set, up to 8 refreshes postponed and 8
pulled in, as firmware programs it). The performance tests (`stream_rd`, `idle_read_latency`,
`cam_mix`, `display_latency`) measure over a window of 8.5 tREFI that opens only once the refresh
of every rank is in steady state under the test's load (pulled-in credit spent; with five ports
saturating, the first REF forced by the postponement limit issued; the one-port `stream_rd`
window: its row; the rule is in `doc/testplan.rst`), and fail unless the window holds at least
floor(8.5) - 1 = 7 REFs of every rank; the table gives the REFs per rank. Figures are from the CI
runs (`.ci/run`) of this revision unless the row says otherwise (the vision_main runs with the
fast boot except those listed for full training in `doc/testplan.rst`, "Bring-up paths"), each
with the command that measures it:

| figure | target | measured | REF in window (per rank) | make target |
|---|---|---|---|---|
| DFI read-slot use, one port streaming 256 B reads (8 beats of 32 B, at most 32 outstanding, R always ready, a 64 KB region of one rank read over and over), tREFI 7.8 us (12,480 nCK; the `T_REFI` reset value is half that), tRFC 560 nCK, postpone 8, pull-in 8, over 8.5 tREFI from the cycle after a REF of the streamed rank at least half a tREFI after the one before that leaves its `REF_STATUS` owed count at 0 or above (the window holds that REF's tRFC and 8 more) | >= 90 % | 60.13 % (MISS: port bound 62.5 %; the same at seed 2, run separately) | 8, 9 | `make test CFG=vision_main TEST=stream_rd SEED=<n>` (n = 1, 2) |
| DFI read-slot use, two ports streaming 256 B reads (each port half of the region; window once the refresh of every rank is steady) | >= 90 % | 95.35 % | 8, 8 | `make test CFG=vision_main TEST=stream_rd SEED=1` |
| same, dashcam_lite (32 beats of 8 B; one port / two ports) | >= 90 % | 59.55 % (MISS, port bound) / 94.62 % | 8 / 8 | `make test CFG=dashcam_lite TEST=stream_rd SEED=1` |
| isolated read to an idle bank, first beat beyond tRCD + CL (median / worst) | <= 16 core cycles | 15 / 16 | 9, 8 | `make test CFG=vision_main TEST=idle_read_latency SEED=1` |
| same, dashcam_lite | <= 16 core cycles | 16 / 16 | 8 | `make test CFG=dashcam_lite TEST=idle_read_latency SEED=1` |
| DQ utilization, camera mix (sources, rates, burst sizes and the address map programmed: `doc/testplan.rst`, `cam_mix`) | >= 70 % | 79.13 % | 8, 8 | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| row-hit rate, camera mix | | 78.11 % | 8, 8 | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| DQ utilization, camera mix with the reset address map (no map programming) | >= 70 % | 68.99 % (MISS; run separately on this revision's RTL) | 8, 8 | `make test CFG=vision_main TEST=cam_mix SEED=3 PLUSARGS="+DV_MAP_RESET +DV_CAM_LAYOUT=0"` |
| DQ utilization, camera mix with write CRC and its retry on | >= 70 % | 75.72 % (run separately on this revision's RTL; the log shows write CRC on but does not echo the retry setting) | 9, 8 | `make test CFG=vision_main TEST=cam_mix SEED=3 PLUSARGS="+DV_WR_CRC=1 +DV_CRC_RETRY=14"` |
| display worst read latency, display at top QoS, five ports saturating, one refresh excepted; from the AR handshake to the first R beat | <= 250 core cycles | 52 (161 over all reads, 45 reads overlapping a refresh of their rank excepted; DQ 81.1 %) | 8, 8 | `make test CFG=vision_main TEST=display_latency SEED=1` |
| same, the other five ports saturating with random reads and writes, 10 % partial and 20 % narrow writes | <= 250 core cycles | 121 (216 over all reads, 33 excepted; DQ 69.6 %) | 8, 8 | `make test CFG=vision_main TEST=display_latency_pw SEED=1` |
| same, the other five ports offering single-granule reads and writes without a break (half of the writes partial), every one to the rank and bank of the display's next read in another row; a window of 16,064 core cycles of load (5.1 tREFI with refresh on; not the steady-state window of the tests above) | <= 250 core cycles | 61 (216 over all reads, 18 excepted; DQ 51.9 %); seeds 2 to 4 (run separately): 59, 62, 63 | 5, 5 | `make test CFG=vision_main TEST=display_latency_bank SEED=<n>` (n = 1 to 4) |
| column commands to one bank with queued row hits (reads), refresh spans excluded | one per tCCD_L (2 core cycles) | one per 2 core cycles (4,809 intervals), no lost slot | | `make test CFG=vision_main TEST=col_rate SEED=1` |
| column commands over alternate bank groups, reads / writes, refresh spans excluded | one per core cycle (tCCD_S) | 1.00 / 1.00 (7,684 / 7,660 intervals, no lost slot) | | `make test CFG=vision_main TEST=col_rate SEED=1` |
| same, dashcam_lite: one bank / alternate bank groups, reads | one per 3 / one per 2 core cycles | met / MISS (0.4998 and, writes, 0.4988 per core cycle: no lost slot with a queued read; slots without one) | | `make test CFG=dashcam_lite TEST=col_rate SEED=1` |
| write column commands with write CRC on, alternate bank groups (10-UI bursts, 5 nCK apart on the DFI phases), refresh spans excluded | one per 5 nCK (4 of 5 core cycles) | 0.80 per core cycle, mean distance 5.000 nCK over 7,322 distances; bursts CRC-checked by the device model, 0 mismatches | | `make test CFG=vision_main TEST=wr_crc_rate SEED=1` |
| same, dashcam_lite | one per 5 nCK (2 of 5 core cycles) | 0.40 per core cycle, 5.000 nCK over 4,569 distances; bursts, 0 mismatches | | `make test CFG=dashcam_lite TEST=wr_crc_rate SEED=1` |
| write-CRC retry, random traffic of all ports with bit errors in 1 % of the write bursts | every beat right | 39 of 5,714 bursts corrupted, 39 CRC alerts, 37 retries in 32 sequences, every failed burst re-sent with its data, 0 beat mismatches | | `make test CFG=vision_main TEST=wr_crc SEED=1` |
| same, dashcam_lite | every beat right | 9 of 2,442 bursts corrupted, 9 retries, all re-sent, 0 mismatches | | `make test CFG=dashcam_lite TEST=wr_crc SEED=1` |
| write-CRC retry limit, errors on every write to one address | `WRITE_CRC` uncorrectable after `RETRY_MAX` retries, issue stopped | 3 retries at `RETRY_MAX` 2 (4 sends), then uncorrectable within its bound, issue stopped | | `make test CFG=vision_main TEST=wr_crc_persist SEED=1` |
| reads right behind suspect writes to the same granule | the new data after the retry | 16 failed bursts re-sent, 16 held reads re-issued, 0 mismatches | | `make test CFG=vision_main TEST=wr_crc_rd_hold SEED=1` |
| activation counting, victim mode, more aggressors than K (7 rows, K = 4), threshold 24 | every row within threshold + window ACTs / (K + 1) | 210 triggers, 420 victim pairs, 3,162 device checks, 0 above the bound | | `make test CFG=dashcam_lite TEST=row_hammer_many SEED=1` |
| source grouping: row-hit rate FR-FCFS / grouping, mean same-source run | | 96.97 % / 96.97 %, run 1.00 -> 2.21 (cap 4; 79 runs reached the cap, none beyond it) | | `make test CFG=vision_main TEST=grouping SEED=1` |
| worst normal read under continuous writes (drain limits 16 writes, 64 cycles), reads overlapping a refresh excepted | within the bound of doc/units/txn.rst | 89 against the test's bound of 140 core cycles (T + 3, one below the specification's T + 4; 33 without writes) | | `make test CFG=vision_main TEST=drain_read_wait SEED=1` |
| LOW port with a read reservation of 1.05 GB/s, other ports saturating (regulator on / off) | >= reservation while the read pool accepts (the load condition of the port arbiter's specification) | 1.688 / 1.296 GB/s (the load condition held in 26,037 / 24,539 of 26,520 cycles) | | `make test CFG=vision_main TEST=min_bw SEED=1` |
| read-modify-write, insertion to the merged write's grant / rate to open rows | about 28 cycles / one per 7 cycles (specification's estimate) | 32 / one per 8.38 cycles (MISS) | | `make test CFG=vision_main TEST=rmw_mix SEED=1` |
| patrol scrub pass of 64 granules under a steady port read load (`SCRUB_AGE_LIMIT` 256) | within the bound of doc/units/ecc.rst | 20,949 against a bound of 32,414 core cycles (scrub reads and results counted from the scrub port: every read taken gives one result) | | `make test CFG=vision_main TEST=scrub SEED=1` |
| training of both ranks (write leveling, read gate, read eye; 128 taps each, all lanes in parallel) | every lane of every rank within one tap of the true delay | met on all 18 lanes (9 per rank, every lane with different delays on the two ranks); a lane of rank 0 set out of range ends in the INIT fault, its interrupt 8,182 core cycles after the start (a second start: it includes the 8 cycles of `STOP`) | | `make test CFG=vision_main TEST=training SEED=1` |

"One refresh excepted" is the requirement's: the bound applies to the display reads that overlap
no refresh of their rank (no REF of the read's rank between AR and the first R beat, and the AR
not within tRFC after such a REF); the test prints the worst over all reads beside it. Each of these four tests fails on a miss of its
target. The one-port streaming target stays a known miss:
one 256-bit AXI port at 500 MHz carries at most 16 GB/s, 62.5 % of the 25.6 GB/s DQ peak, so one
port cannot reach 90 % of the read slots whatever the scheduler does; the two-port figure is the
scheduler's. The camera tests program the address map the way firmware would for their frame
placement (frames spread over both ranks and the bank bits by the XOR hash, 12 write slots for each
ISP port, write drain between 16 and 4 entries).

Verification status: `.ci/run` ran on this revision (before the last changes to the documents),
on an 8-core host beside the end of the vision_main synthesis, and passed: lint, elab and builds
pass; `make regress` ran 161 top-level runs: 155 passed and 6 failed as listed (`stream_rd` in
both configurations, `col_rate` and `min_bw` in dashcam_lite, `rmw_mix` and `row_hammer_race` in
vision_main: known issues); 30 unit runs, 29 pass and `rhm` is a listed known failure; `make
coverage`: 99.25 % of lines and 97.55 % of branches, every unit at least 96.59 % of its lines and
95.36 % of its branches (the register block 100 % / 99.11 %), 713 of 797 bins hit and the other 84
listed (three bins listed as known misses were hit); `make formal` proves all ten harnesses by
k-induction (arbiters, age matrix, synchronous FIFO, asynchronous FIFO with and without its
asynchronous write stop, return-buffer and write-slot credits, tFAW window, minimum-bandwidth
regulator); `make mutants`: 35 rows, 31 killed (m36 among them: a listed known failure made to
fail in another way; m03 by the top-level test `wr_recovery`), m21 and m30 proved equivalent, m25
and m28 waived, 0 survivors, 0 errors. The figures of the table above are from that run's tests
(same seeds), but for the further seeds of the display rows and of `stream_rd` and the two
camera-mix variants, run separately on the same RTL.

Synthesis and layout. `make synth CFG=dashcam_lite` of this revision's RTL (ABC over three
processes, 21 minutes beside other runs): 333,409 cells (49,718 flops), 45,362.6 um^2; worst
setup slack before placement at the slow corner core_clk +251.7 ps, aclk +520.3 / +555.6 ps, pclk
+6,736.6 ps, 0 failing endpoints (worst path from the safety monitor's replay-buffer head through
the data buffers and a port back into the safety monitor's injection count, depth 50). `make synth
CFG=vision_main` of this revision's RTL (ABC over four processes, 1 h 39 min with its timing
report, beside other runs): 1,427,607 cells (185,829 flops, 85 register-file macros), 197,624.0
um^2; core_clk -290.6 ps with 175 failing endpoints (MISS, known issues), aclk +383.9 to +401.4
ps, pclk +6,736.6 ps; the transaction scheduler maps to 271,205 cells there. Unit synthesis
at vision_main (`syn/unit_synth.sh`, ASAP7 slow corner, no wires, then OpenSTA at 2,500 ps), an
earlier revision: transaction scheduler 252,814 cells, +171.1 ps; command scheduler 56,577
cells, worst path 1,581 ps; bank machines 27,575 cells, 1,116 ps; ECC 49,668 cells, decode
stages 759 and 794 ps.

Layout unit by unit (`make pnr CFG=dashcam_lite PNR_UNITS=<unit>`, `PNR_JOBS=3`, two cores
each), stock OpenROAD flow, 400 / 500 / 100 MHz, with the constraints of doc/integration.rst
("Timing constraints and sign-off": each crossing bit cut within one period from the whole
design's timing, 0 ps minimum delays counted from the unit's own clock tree, the core reset timed
as a core_clk input; setup, hold, recovery and removal at both corners). The refresh unit and the
patrol scrubber, whose RTL changed in this revision, are laid out on this revision's
`dashcam_lite` netlist, with the hold repair aiming at 20 ps of margin (`syn/config.mk`; the
scrubber missed removal by 4.0 ps at the fast corner without it); the other eight rows are
layouts of earlier revisions' netlists, whose RTL for those units is the same (not laid out
again, and without that margin). A unit's input bits that drive nothing in its
netlist (configuration fields it does not use) are removed before layout, so the dies are sized by
cell area (about 50 % utilization): the first ten units kept 180 to 1,205 of their 2,944 to 3,623
port bits (the firewall log all 477).

| unit | cells | area um^2 | utilization | setup WC / BC | hold WC / BC | recovery / removal | total negative setup slack (WC + BC) | DRC | unrouted nets | sign-off | make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| init | 5,564 | 596.7 | 49.0 % | +133.4 / +220.9 ps | +21.3 / +5.4 ps | +1,507.0 / +8.3 ps | 0.0 ps | 0 | 0 | met | `make pnr CFG=dashcam_lite PNR_UNITS=init` |
| interference monitor | 4,473 | 538.1 | 46.9 % | +146.1 / +239.3 ps | +14.6 / +4.5 ps | +1,675.1 / +3.9 ps | 0.0 ps | 0 | 0 | met | `make pnr CFG=dashcam_lite PNR_UNITS=intf_mon` |
| refresh | 3,468 | 374.9 | 48.2 % | -10.5 / +45.9 ps | +51.5 / +21.4 ps | +1,520.1 / +26.2 ps | -10.5 ps | 0 | 0 | MISS | `make pnr CFG=dashcam_lite PNR_UNITS=refresh` |
| power | 2,084 | 223.7 | 51.3 % | +200.4 / +284.9 ps | +23.8 / +7.5 ps | +1,684.5 / +3.2 ps | 0.0 ps | 0 | 0 | met | `make pnr CFG=dashcam_lite PNR_UNITS=power` |
| ECC error log | 2,098 | 234.7 | 53.9 % | +88.4 / +136.9 ps | +5.6 / +2.8 ps | +1,685.6 / +0.2 ps | 0.0 ps | 0 | 0 | met | `make pnr CFG=dashcam_lite PNR_UNITS=ecc_log` |
| patrol scrubber | 1,918 | 209.0 | 53.2 % | +239.7 / +376.3 ps | +37.7 / +16.2 ps | +1,646.3 / +19.8 ps | 0.0 ps | 0 | 0 | met | `make pnr CFG=dashcam_lite PNR_UNITS=ecc_scrub` |
| bank machines | 8,058 | 924.3 | 48.1 % | -167.7 / -77.5 ps | +17.7 / +5.5 ps | +1,538.1 / +6.9 ps | -7,397.9 ps | 0 | 0 | MISS | `make pnr CFG=dashcam_lite PNR_UNITS=bank_ctrl` |
| command scheduler | 11,240 | 1,258.8 | 46.7 % | -178.6 / +3.0 ps | +23.3 / +9.9 ps | +1,607.5 / +7.3 ps | -463.0 ps | 0 | 0 | MISS | `make pnr CFG=dashcam_lite PNR_UNITS=cmd_sched` |
| port arbiter | 5,296 | 604.0 | 49.6 % | -175.9 / -47.5 ps | +0.1 / -3.2 ps | +1,553.5 / -2.4 ps | -1,827.8 ps | 0 | 0 | MISS | `make pnr CFG=dashcam_lite PNR_UNITS=port_arb` |
| firewall log | 2,236 | 243.2 | 55.8 % | +259.4 / +464.2 ps | +26.8 / +9.6 ps | +1,682.5 / -1.9 ps | 0.0 ps | 0 | 0 | MISS | `make pnr CFG=dashcam_lite PNR_UNITS=fw_log` |

Five units meet every check at both corners; the bank machines, the command scheduler, the port
arbiter and the refresh unit miss setup on paths from an input port to an output port through
the unit (the bank machines' next candidate into their order keys, depth 5; the maintenance
requests into their readies, depth 9; a port's write request into the pool insertion, depth 11,
where the port arbiter also misses hold by 3.2 ps and removal by 2.4 ps at the fast corner; the
command scheduler's maintenance grant into the extra-REF done pulse to activation counting, depth
4, with 101 ps of the period left to the unit by its budget), and the firewall log misses
removal by 1.9 ps. The other eight units are not laid out and `make sta CFG=dashcam_lite` has not
run (known issues, `make pnr`).

CI time: `.ci/run` of this revision took 1,551 s on an 8-core host beside the end of the
vision_main synthesis (lint, elab and builds 425 s; tests 804 s; coverage 11 s; formal 5 s;
mutants 306 s). Its CPU time (user + sys) was about 8,450 s: 7,666 s in the steps of
`build/ci/cpu_times.txt` and 787 s in the planted faults' builds, runs and proofs, so about 70
minutes on two cores, over the 60 of the target (MISS, known issues; estimated from CPU times; no
`.ci/run` pinned to two cores was made).

## Known issues

Each line: what, and why. Tests that fail now are also in `dv/tests/known_fail.txt` or
`dv/unit/known_fail.txt`; they run in the regression without failing it.

Core clock, area and layout
- core_clk at vision_main misses 400 MHz before placement (fifth attempt at the figure; MISS):
  `make synth CFG=vision_main` of this revision's RTL ("Synthesis and layout" above) gives -290.6
  ps with 175 failing endpoints (total -15,847 ps), every failing path from the safety monitor's
  write-retention or replay-buffer head through its read release and the data buffers into a
  return buffer's RAM read enable or pick time-out register (depth 52 to 55; 174 of them end in
  the six return buffers, one in the safety monitor); the previous revision's missed by -255.5
  ps on the same paths, an earlier one by -342.5 ps. Registering the release at the
  safety-monitor / data-buffer boundary, or computing the head's compare a cycle ahead, removes
  it (not done). The worst path of this revision's `dashcam_lite` synthesis runs through the same
  release, from the replay buffer's head (+251.7 ps there).
- Transaction scheduler area at vision_main: 271,205 cells in that synthesis (252,814 at unit
  synthesis of an earlier revision, `syn/unit_synth.sh elb_txn_sched vision_main <dir>`) against the limit of 200,000
  (doc/architecture.rst, "Scheduler datapath in index form"; MISS): pick entries 42.0k, candidate
  extraction 34.9k, age matrices 25.0k, pick banks 16.4k, pool read ports 15.6k, ordering 15.1k
  (unit synthesis).
- `make pnr CFG=dashcam_lite` has not passed, after five attempts at the layout of the result
  (MISS): of the 18 units of `syn/pnr_units.txt` the ten in the layout table above are laid out
  (the refresh unit and the patrol scrubber on this revision's netlist, the others on earlier
  revisions' with the same RTL), five of them meeting setup, hold, recovery and removal at both
  corners, and the bank machines, the command scheduler, the port arbiter (setup through
  port-to-port paths, about -170 ps at the slow corner), the refresh unit (setup -10.5 ps on the
  extra-REF done pulse, the combinational end of the command scheduler's grant; -16.9 and -17.4
  ps in the two layouts of the previous revision, whose RTL of the pulse is the same) and the
  firewall log (removal, -1.9 ps, laid out before the hold repair's margin) missing; the other eight are not laid out (the AXI ports, the transaction scheduler, the DFI
  interface, the data buffers, the ECC datapath, the safety monitor, the register block and
  activation counting: 17,000 to 50,000 cells each, not started before this revision was
  submitted). So `make sta CFG=dashcam_lite` (the assembled units at both corners) has not run on laid-out units, and the
  release check has not passed: the block is not released. With the unused port bits removed,
  units of 1,900 to 5,600 cells took 7 to 89 minutes and the bank machines and the command
  scheduler (8,000 and 11,000 cells) 2 h 6 min and 2 h 27 min, three layouts at a time on two
  cores each; the data buffers (the previous revision's netlist, ports removed: 2,714 of 5,438 bits kept) reached
  12.3 GB in detailed routing after 49 minutes and were stopped. The failing paths are cut by
  the budgets within one period across units: registering the bank machines' order keys, the
  command scheduler's maintenance readies, the port arbiter's insertion or the refresh unit's
  extra-REF done pulse (one cycle later, with the rank's request masked in that cycle) would take
  them out of the budget (not done). The top level is not laid out: the nets between units have no
  parasitics. Each unit's clock tree is built alone (inter-unit skew shows only in `make sta`);
  port 0's layout stands for every port, and the assembly drops the same removed bits of every
  port instance (nothing checks that the other ports leave the same bits unused). ABC over
  three processes (`ELB_ABC_JOBS`) gave the same netlist figures as one process on the previous
  revision's dashcam_lite synthesis but was not shown faster on an 8-core host running other
  builds (59 minutes there, 36 minutes serial for an earlier revision on a less loaded host).
- Gate-level: `make gl-test` ran `smoke` on an earlier revision's `dashcam_lite` netlist (before
  the write-CRC retry, activation counting and init `STOP`; not run on this revision's), which
  passed its scoreboard (9 checks,
  training included): the netlist flattened onto the Liberty cell models (694,169 cells, 353 s),
  Verilator build with one C++ job 48 minutes in all (17 minutes of CPU), run 94 s. Verilator has
  no X, so this run starts from random flop values, not from X. `make gl-xcheck` (Icarus, from X)
  did not complete on that netlist: the Icarus compile of the flattened netlist was stopped after
  76 minutes (49 minutes of CPU); it passed on the hierarchical netlist two revisions ago (36
  control outputs, 169 bits, known from core cycle 64 to 256 after reset; compile 1,882 s).
  Icarus 13 cannot compile the testbench (it stops at the configuration package's named
  assignment pattern), so `smoke` from X under Icarus is not possible with this testbench. The
  cell models have no ICG clock gate (Yosys cannot read its Liberty function). Testbench probes of
  RTL internals (coverage, logs, race cover points, the self-test error-position check of
  `bist_fail`) are left out of the gate-level build (`ELB_GL`). `s_axi_wready` is 1 on both ports
  after reset with no write address accepted (the W buffer accepts ahead of AW; not checked
  against the port specification).
- The clock-domain crossing constraints (`syn/elb_cdc.tcl`: Gray pointers bounded to the smaller
  of the two periods) apply in the `dashcam_lite` synthesis above, which meets aclk and pclk with
  margin.
- Files above the coding standard's 600 lines: `elb_safety` (1,039), `elb_regs_file` (955),
  `elb_port` (950), `elb_txn_sched` (858, about 140 of them assertions), `elb_init_train` (829),
  `elb_safety_replay` (765), `elb_port_cdc` (725), `elb_init` (634), `elb_dbuf_rob` (624),
  `elb_refresh` (620); the top `elb_ddrc` (1,385) and the packages are declarations and
  connections (the register map package is generated).

Performance
- One-port streaming misses 90 % of the DFI read slots (figure and conditions in the results
  table): the port bound (above). `stream_rd` fails on it in both configurations, listed in
  `dv/tests/known_fail.txt` by that error ("performance target missed: DFI read-slot use, one
  port"); its two-port figure is checked and met.
- The AW, AR and W FIFOs show an entry one aclk edge after its write, so that an entry whose
  write a port reset cuts is never shown: the AR crossing takes up to 4 core cycles
  (doc/architecture.rst, "Latency budget"), and the isolated read in dashcam_lite is at the
  16-cycle target with no margin (results table).
- Write CRC on: distances from a write are one core cycle longer even for a write placed without
  slip (up to R - 1 nCK more than needed), write to write in one bank group takes one cycle more
  than tCCD_L, and a write slipped onto the next cycle's row phase costs that cycle's row slot (one
  write in four at vision_main, one in two at dashcam_lite). The camera mix with CRC and its retry
  on (`make test CFG=vision_main TEST=cam_mix SEED=3 PLUSARGS="+DV_WR_CRC=1 +DV_CRC_RETRY=14"`,
  target 70 % of the data UIs) gives 75.72 % (results table). `col_rate` assumes one column phase and BL8 and is
  not run with CRC on. With the retry on, a write-data slot stays held for the CRC window after its
  write's issue, so `dashcam_lite`'s eight slots carry at most about eight granules per window
  (`wr_crc_rate` with the retry on loses write slots; it runs with the retry off).
- Camera mix with the register reset map (no map programming) misses 70 %: 68.99 % (results
  table; second attempt at the figure).
- Read-modify-write misses the specification's estimate (about 28 core cycles per RMW to an open
  row, one per 7 cycles with four in flight; the figures in the results table): `rmw_mix` fails in
  vision_main on those bounds only (every beat passes; the test compares with 26 and 6.5);
  dashcam_lite prints 32 and one per 8.97 (`make test CFG=dashcam_lite TEST=rmw_mix SEED=1`).
- `col_rate` (b) fails in `dashcam_lite`: three slots of the window had no read queued (at least 10
  cycles, the insertion-to-DFI latency and margin) in an open bank, so the rate misses one per 2
  core cycles; no slot with a queued read was lost. The 8-entry read pool does not keep the banks
  supplied through the deeper pick. `col_rate` (c), writes: in `dashcam_lite` the two ports do not
  keep a write queued in every slot, so the write rate is printed as port-limited. `col_rate`
  programs a refresh postponement of 1 and no pull-in so that its windows hold REFs; it does not
  yet use the performance tests' steady-state window at 8 and 8.
- Transaction scheduler: a bank whose best pick level holds one entry and whose second-best level
  holds two or more forms no third pick position, so after a column grant the next candidate
  register is empty for up to two cycles and that bank's third column command comes one cycle
  later than tCCD_L allows; with grouping and a cap of 1, a column grant that starts a new source
  hides every candidate not of the previous source for one load. Newly inserted requests become
  candidates from insertion + 5 (fast path: + 1); the drain read-wait bound of the specification
  is T + 4 (`drain_read_wait` checks T + 3: results table). Source grouping has no look-ahead
  (same-source run in the results table).
- Display latency bound: the rules of doc/units/txn.rst ("Wait of a high-priority read") bound a
  HIGH read's wait at about 657 core cycles in vision_main (four 256-byte display bursts
  outstanding; the bypass guard's write passes dominate), above the requirement's 250, while
  every measured display test meets 250 (results table); and no bound follows for writes to the
  display's granules, other ports' HIGH, REG or boosted reads, no free reserved entry, the
  commands of guard-passed entries, or controller and PHY updates (same section). MISS of the
  bound, not of the measured figures.
- Command scheduler: conservative around maintenance commands (a maintenance grant waits for the
  whole rank to be idle; bank commands wait three cycles after a maintenance command of their
  rank); the picks run beside the maintenance arbitration, so a maintenance grant leaves the column
  slot empty when the column winner is to its ranks; the RDA/WRA-to-ACT bound may be up to two
  cycles longer than DDR4 needs; the training MPR read loads no column timer. The order module is
  27,179 cells at vision_main (`syn/unit_synth.sh elb_cmd_order vision_main <dir>`; it compares
  the full key width, of which 8 bits vary).
- Performance windows wait for steady-state refresh (`doc/testplan.rst`): about 8 tREFI of load to
  spend the pull-in credit, about 16 with five ports saturating, so those tests run two to three
  times as many cycles; the steady state is judged from the device side, and a load whose debt
  keeps rising after the window opens fails on its REF count.
- `min_bw` fails in dashcam_lite: the 8-entry read pool is full in about 40 % of the cycles under
  that traffic, so the regulator guarantee's load condition holds in 62 % of the window, below the
  test's 95 % guard (the guarantee held over every load run; `make test CFG=dashcam_lite
  TEST=min_bw SEED=1`).
- The minimum-bandwidth guarantee is stated only for every enabled rate at most WINDOW / NP;
  `RD_HP_RESERVE` at or above the read-pool size acts as the pool size minus one (not tested).
- Single-beat AXI bursts run at 80 % of the aclk rate (one granule per core cycle into the pool;
  doc/units/port.rst); data buffers forward at most once every two core cycles.

Function
- Address firewall: a denied write granule takes a write-data slot and the SRAM write port before
  it is dropped; denied reads are answered one granule at a time through the decode-error path; a
  region change while a burst is split can divide the burst between the old and the new table
  (not tested: the tests change regions only with the ports idle); the APB access's `pprot` is not
  checked (the locks protect the table after boot); `FAULT_CNT[FIREWALL]` counts one event per port
  and cycle while `FW_CNT` counts every denied granule; the firewall interrupt is the fault-class
  interrupt. No legal AXI burst crosses a 4 KB boundary, so the coverage bins of a burst over
  several regions stay empty; the order of violations within one core cycle is not observed by
  `firewall`. Denied writes reach the fault output at up to 10 core cycles, exactly the bound
  (7 + 3; the AW, AR and W FIFOs show an entry one aclk edge after its write; `make test
  CFG=<cfg> TEST=firewall SEED=1`).
- Read-modify-write: an uncorrectable read inside a read-modify-write poisons the granule and
  raises ECC_UE, but the write's B response was already OKAY (writes are posted). With the
  write-CRC retry on, a port read held in the retention FIFO that a later replay issues again
  reports its ECC result again (the result is released when the read leaves the replay buffer;
  not run). ECC results wait for that release: with CA parity on they are reported at
  max(fill, issue + `ALERT_WINDOW`) + 3 (doc/units/safety.rst, "Fault reporting"), which slows the
  patrol scrubber (two reads in flight). RMW reads and write-backs are counted in the statistics and
  the interference monitor of the port they serve; scrub reads in those of port 0.
- Uncorrectable stop and second start: while any partial write is
  unmerged the last free read entry is kept from port reads for its RMW read; with
  `RD_HP_RESERVE` = 1 that is the entry reserved for high-priority and regulated reads, so their
  reservation does not hold then (doc/units/arb.rst does not say so).
- Write-back of corrected data queues four granules: a corrected read arriving while all four are
  in use is not written back (counted in WB_DROP_CNT, which may lag a drop by a few cycles). A
  write-back is offered as soon as its line is in its slot, so it can reach the write pool before
  its read's result is released; an uncorrectable stop then drops only the write-backs still
  queued. When a replayed write of the granule marks a write-back stale, it is dropped
  (WB_DROP_CNT + 1), the read's second delivery is not captured, and the replayed write covers
  the granule.
- Patrol scrubber: with `SCRUB_AGE_LIMIT` = 0 (reset) a scrub read may wait indefinitely under a
  steady port read load; with a limit the pass bound holds only while high-priority reads do not
  keep the read pool's reserve full, and it takes the pool's worst service time as measured by the
  test; an escalated scrub read holds back port reads, high-priority ones included, for up to two
  cycles. Scrub reads wake ranks from power-down and self-refresh.
- Alert sequence and low-power ranks: the sequence wakes every rank in power-down or
  self-refresh before its PREA (`alert_power_down` covers power-down in both configurations).
  No test has a rank in self-refresh when an alert comes; such a rank's wake also waits while
  the refresh unit reports its due level there (a DFI update window), which the sequence holds
  off, and that case has not been examined.
- Training: the sweeps are serial and fixed (128 taps per step, rank after rank). Refresh windows
  during training close as soon as nothing is owed; they are tested directly only against a
  stand-in refresh source (`init_train`); with CA parity on each window opens `ALERT_WINDOW` + 6
  cycles after its exit MRS and closes `ALERT_WINDOW` cycles before the next entry MRS, so no
  window REF shares an alert window with a training MRS. An alert during a training refresh
  window (an errant REF) shows the refresh unit's held next REF and the training's repeat MRS at
  the resume together, and their order is the command scheduler's pick: a REF could land in
  write-leveling mode (not seen in a run). A never-granted init request keeps the sequencer in
  `ABORT` until reset (the fault is reported at the time-out).
- Safety monitor: with CA parity enabled a read's data and its ECC result are held until its
  command leaves the alert window; after an uncorrectable stop, requests not yet issued wait
  until software disables the ports and starts init again, and no refresh, ZQ or power command
  issues while stopped (the DRAM contents are lost at that start). An urgent refresh waits for a
  running replay sequence only up to the sequence's next refresh window, and a REF that its
  device may have ignored is handed back at the capture that ends its alert's hold and issued
  again in the window before that attempt's PREA, once per alert that hits it
  (doc/units/safety.rst, "Refresh hand-back", "Refresh window"); with restarts on every re-issued
  REF the wait grows by one bound per restart, which software keeps below one interval only for
  the restarts it allows. In each window the lower ranks' urgent REFs come first, one operation
  at a time, and a re-issued REF waits there for the tRFC of its first issue, so a rank can wait
  up to about one tRFC per lower rank whose REF was hit too. That bound assumes the replay buffer
  has room for the REF (a very long sequence filling it keeps the window closed), and a
  controller update already past its start when the alert came can take its PREA in the window
  and overlap the replay (the safety unit cannot tell the update's PREA from the refresh's). The
  lost-read path inside a running sequence, the window before the PREA and the scrub-read loss
  at an uncorrectable stop run in the top-level tests `alert_rd_lost`, `ref_urgent_alerts` and
  `recovery_scrub` and in the unit benches `safety_alert` and `ecc_scrub`; a lost read during the
  release at a sequence's end and an init start during the uncorrectable release are checked by
  reading the RTL only. An AW or AR async-FIFO parity
  error is answered as a decode error with the ID and length as read. Async-FIFO parity errors of
  several ports in one cycle count once. `fault_detect` checks B and R async FIFO parity only
  without backpressure. A REF that the alert sequence hands back is issued again also where its device
  executed it (a rank whose device saw no parity error, ALERT_n being shared by the ranks, or a
  REF before the erroneous command within the alert window). The refresh unit counts each
  hand-back as uncertain and holds normal refreshes and pull-ins so that the device stays within
  the pull-in limit for up to P + I - 1 of them (doc/units/refresh.rst, "Refresh per rank");
  only self-refresh, refresh off or a new init clears that count, and no register shows it, so a
  rank with more hand-backs than `REF_CTRL.PULLIN` postpones its normal refreshes further and
  from P + I on gets only urgent ones, outside the pull-in bound (`ref_deadline_alerts` at seed 8
  in dashcam_lite reaches 16 hand-backs on rank 0). Near the 16-REF window limit a rank can see
  17 REFs in 2 x tREFI, as the window counts a handed-back REF as not executed (read from the
  RTL; training keeps its own windows clear of this). The device model marks an extra REF of activation counting at its grant, so
  when the device ignores one, the model takes the REF issued again in its place (a periodic
  one) for it and counts one periodic REF fewer than the controller (read from the testbench,
  not run). The replay's spacing relies on the auto-precharge and the RDA / WRA-to-ACT bounds
  for tRAS and tRP, which does not hold for a timing set with tRAS far above its speed
  bin (about tRAS + tRP > tRCD + tRC + 3 cycles): a replayed ACT to the same bank could then
  come before the internal precharge plus tRP (not tested).
- Write-CRC retry: `wr_crc_race` passes at seed 1 in both configurations; a race that its random
  traffic leaves out is aimed from observed state (the controller update at seed 1 in vision_main;
  the aimed ZQCS and PHY-update paths have not run), and a phase whose event still meets no CRC
  pulse fails. Internal reads (read-modify-write, patrol scrub) are not held behind a retained
  write, so a partial write right behind a write whose burst had a CRC error can merge the
  corrupted data. The refresh phase of `wr_crc_race` (2.5 tREFI of corrupted writes, each after
  the retry of the one before) gets 2 REFs with 34 CRC pulses in dashcam_lite and 4 with 35 in
  vision_main (`make test CFG=<cfg> TEST=wr_crc_race SEED=1`): the REFs pulled in before it leave
  little owed. The cover bin "retry of the window's maximum" is not reached. With DM
  and CRC both on, DDR4 needs tWR_CRC_DM and tWTR_CRC_DM (6 nCK longer at DDR4-3200) while the
  controller adds one core cycle (4 nCK), so software programs the longer values or turns DM off
  (the firmware model turns DM off).
- Activation counting: `row_hammer_race` fails in vision_main in its ALERT_n phase (`make test
  CFG=vision_main TEST=row_hammer_race SEED=1`: row 0x10 of
  rank 0 banks 4 and 12 reaches 10 to 13 ACTs since its victims were activated against the
  guarantee of 9, 20 flags (8 flags in bank 8 on the previous revision's RTL); its first phase aims its race from the refresh unit's interval when the random hammer
  leaves it out;
  the tracker counts the replayed ACTs, taken behind the safety monitor's command mux; not
  analysed further); it passes in dashcam_lite. A held extra REF waits up to three interval expiries (the REF window limit, doc/units/rhm.rst),
  and right after a catch-up of postponed refreshes fewer pull-ins are allowed than
  `REF_CTRL.PULLIN`.
  Rows opened for a request and closed without a column command are counted, not checked (the
  device cannot see the bank's candidate); most are the bank's own precharge after its candidate
  became a row miss. `cam_mix` with the tracker on at the default threshold (its target 70 %) has
  not been run. The `rhm` unit testbench fails 19 of 352,101 checks (`make utest UTEST=rhm
  SEED=1`), all in its CA-parity phase
  ("vic_row changed before its done"): a restart at the end of a replay shows in `vic_row_o` two
  cycles after `replay_active` falls while the safety stop ends in the cycle of the fall, so a
  victim ACT granted in that cycle can take the interrupted sequence's row (a hazard, not
  mended). The refresh unit's FLUSH state (a normal refresh waiting for its rank to fall quiet
  before its PREA) ends after at most 4 x (read pool + write pool) cycles, so row hits of other
  ports no longer hold a refresh, and the ACTs it blocks, until it turns urgent.
- A second init start relies on the software precondition of doc/units/init.rst ("Second start");
  its `STOP` state waits for every open rank to be closed with no time-out of its own (the init
  watchdog times only the DFI handshake), so a rank that never reports closed hangs the start
  without an INIT fault (read from the RTL, not run);
  the refresh unit withdraws a request not yet granted when `ref_en_o` falls at a second start,
  against the rule that a request is held until its grant.
  Writing `SR_IDLE` back to 0 wakes a rank that entered self-refresh on the idle timer, which
  the power states of doc/units/power.rst ("Per-rank states") and doc/registers.rst do not list
  as a way out of self-refresh (the RTL's comment calls it intended). Quiesce needs every aclk
  running while it is entered and left; `qactive` stays high while
  refresh runs outside self-refresh. A reset of the core domain alone while AXI bursts are in
  flight loses those bursts.
- A multi-granule exclusive write needs `PORT_CFG.WR_QUOTA` of at least its granules; a FIXED
  exclusive of more than one beat answers OKAY without reservation.
- The drain limits `SCHED_DRAIN.MAX_WRITES` and `RD_WAIT` reset to 0 (off); firmware programs them.

Verification
- Known failures (`dv/tests/known_fail.txt` and `dv/unit/known_fail.txt`, each with the failure
  it expects): `stream_rd` in both configurations, `col_rate` and `min_bw`
  in dashcam_lite, `rmw_mix` and `row_hammer_race` in vision_main and the `rhm` unit testbench,
  each under its known issue above (for `row_hammer_race` the `rhm` unit bench's hazard is a candidate).
- New tests run in one configuration or with weak spots: `replay_no_bank_issue`,
  `crc_no_bank_issue`, `ref_deadline_alerts` and `ref_deadline_restarts` run in vision_main only
  (two ranks); `ref_deadline_restarts` turns the device model's rule `refresh_periodic` off once a
  rank has had P + I - 1 REFs handed back (counted from the DFI by the hand-back rule), where the
  refresh unit's pull-in bound ends, and keeps `refresh_interval` on.
  `ref_limit_rank1` runs in both, but dashcam_lite has one rank without stagger, so there it
  cannot tell urgency on the device's intervals from urgency on the rank's own (it fails on the
  earlier RTL in vision_main only). `ref_deadline_alerts` counts rises of `fault_ue` from its
  start, after the reset's release: the rise it failed on at seed 8 was recorded at core cycle 0
  (the output's random value before the reset reached its flop); seeds 1, 3, 4 and 8 pass in
  vision_main, 1 and 8 in dashcam_lite.
  `recovery_rmw` checks completion and response codes after the recovery start but no beat data
  (the lost window marks every granule unknown), and does not check that the RMW reads are in the
  replay buffer at the stop in its first case. The display-latency tests except every read that
  overlaps a refresh of its rank, also reads overlapping two REFs; none of them writes the
  display's granules or runs ZQCS or controller updates by default.
  `wb_newer_write` meets the one-cycle window of a write-back in a few of its 123 trials per run
  (`make test CFG=<cfg> TEST=wb_newer_write SEED=1`); its reads are one granule (32 bytes in
  dashcam_lite). The scrub part of `replay_ecc_once` accepts a count range where a replayed read's
  own write-back reached DRAM before the alert (the read then decodes clean). `stat_bytes` cannot
  make a 256-byte granule
  in dashcam_lite within AXI4 (FIXED bursts are at most 16 beats; doc/units/port.rst allows
  FIXED lengths up to 256, beyond AXI4). The device model's self-test (`make regress-long`)
  fails 2 checks in vision_main on a write-leveling case (two ranks in write-leveling mode at
  once); it is not in CI.
- Coverage (`make coverage` over the CI runs of both configurations and the unit testbenches,
  assertion code excluded; figures in the verification status above): in the register block a
  `TIMING_APPLY.REQ` in the apply's commit cycle and the saturation of a 32-bit counter stay
  uncovered (no test makes the first; the second needs 2^32 events). Cover points: the bins not
  hit are listed in `dv/cov/known_miss.txt` with their reasons, among them bins the CI tests do
  not produce (rank-1 command pairs of some bank groups, fault-class and interrupt-enable
  combinations, ALERT_n pulse kinds crossed with widths they cannot have, a merged write-CRC
  pulse of 11 to 47 nCK and `REF_DEADLINE` with its interrupt off) and one bin whose sample is not
  reconciled with its definition (`cg_crc_wr` CRC off on phase 1). The `rhm` unit run, a known
  failure, writes no data file and is not counted. Branches are Verilator's line-coverage points of
  if/else arms, case items and conditional-operator arms.
- Planted faults (`make mutants`, a CI part; deliberate test bugs, each applied to a copy of the
  tree): 30 rows drawn with `shuf` (seed 20261219) and five planted by hand (m31 to m33 write-CRC
  retry, m35 activation counting, m36 against a listed known failure: the run counts as a kill only
  when it fails otherwise than its list entry expects); m06's fault is on the line that clears the
  port's hold, placed by hand (its drawn line is not in the design; same fault kind). Each binary is
  built once as a faulted copy holding every row's fault behind its own run-time select
  (`+ELB_MUT`), and each
  test must first pass on its copy with the select at 0; a faulted top-level run gets a cycle
  watchdog of four times the fault-free run. Rows of type `eqy:` are proved by register
  correspondence (ports and `*_q` registers matched, memories as registers, each partition by
  induction with the sby strategy; an unproved partition counts as not equivalent; the installed
  eqy's sat strategy proves every partition holding a register without checking it, so it is not
  used: doc/testplan.rst, "Planted faults"). m25 and m28 are waived by inspection (eqy cannot
  reach behind the R async FIFO or use the scrub-port contract). The result of the CI run is in
  the verification status above. m34 (the trigger compare `>=` made `>`, a trigger one ACT late)
  is held out of the table: it survives `row_hammer_many` (the guarantee's slack
  covers one ACT) and is killed only by the `rhm` unit bench, whose fault-free run fails in its
  CA-parity phase, so the runner cannot count that kill. It returns to the table with a test that
  passes without it.
- Unit-testbench builds do not flag an input port of the unit left unconnected (such an input
  takes a value that depends on the seed, so the bench can fail on some seeds only).
- Formal: the tFAW proof assumes tFAW constant after reset and at most 15 core cycles (the shipped
  configurations program 9 and 14); the credit and tFAW proofs need harness invariants over the
  modules' internal state, asserted in every cycle.
- `txn_sched` unit testbench: timing rule 2 (the candidate two cycles after a column grant shows the
  next entry it showed before, unless the pick's order changed) is not checked for a grant whose
  bank holds an entry with an age flag undecided in the three cycles before the grant.
- The unit testbench `safety_flt` does not connect the `prog_ue_i` input of `elb_safety_flt`.
- Independence of tests: the port arbiter's (`port_arb`) and the scrubber's (`ecc_scrub`) unit
  testbenches, the `counters` test and the error-log section of `ecc_error` were written together
  with the RTL of those units, from their specifications; the other tests of those units
  separately from it.
- Statistics counters: saturation is not exercised in simulation (32-bit counters); the read
  latency histogram counts core-side latency, the AXI latency is up to 21 core cycles longer
  (doc/units/regs.rst, `STAT_LAT_BIN`).
- CI on two cores misses the 60-minute target by its estimate (MISS): about 8,450 s of CPU time,
  70 minutes on two cores, from the CPU times of its steps on an 8-core host beside a synthesis
  run ("CI time" above; how they are taken: doc/integration.rst, "Build, lint, test and
  synthesis"); the previous revision's run with nothing beside it took about 6,980 s (58 minutes)
  and one beside other builds about 9,600 s, so the figure depends on the host's load, and no
  run of this revision was made on an idle host or pinned to two cores. The three tests added in
  this revision (`ref_deadline_restarts` at two seeds, `alert_rd_lost` and `recovery_scrub` in
  both configurations) take about 380 s of it. The top-level tests take 4,920 s in all; the vision_main ones boot with
  stored training values except those about init and training
  (bring-up 5,817 instead of 20,337 core cycles: `make test CFG=vision_main TEST=smoke SEED=1`
  without and with `PLUSARGS=+DV_FULL_TRAIN`), and the planted faults run at the Makefile's
  optimization and stop at their first deciding failure line.
