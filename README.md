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

`.ci/run` installs what it uses and runs it in timed parts: `make -j lint elab regress-build` (every
simulator and unit testbench built beside lint and elab under one jobserver), then `make regress`
and `make formal`. Every simulator and unit testbench is built with Verilator's line and user
coverage, so `make coverage` after `make regress` reads the data of the CI runs; it is not a CI part
yet (it fails its branch threshold: known issues). `make mutants` builds its faulted copies (without
coverage, at -O0) for the unit testbenches and the `dashcam_lite` simulator only; it is not a CI
part yet either (no whole pass has completed on this revision: known issues). `make elab` needs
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
| `make coverage` | after `make regress`: line and branch coverage of `rtl/` per unit and whole (at least 90 %, exclusions in `dv/cov/exclusions.txt`) and every cover point's bins (misses listed in `dv/cov/known_miss.txt`), from the data files of the CI runs; not in CI |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.txt` (deliberate test bugs, each on a copy of the tree, located by its old text near the recorded line) against their tests, or proved equivalent by eqy (`dv/mutants/eqy/`); fails on an error row or an unwaived survivor; not in CI |
| `make synth CFG=<cfg>` | ASAP7 synthesis in the stock OpenROAD flow and a setup report at the slow corner before placement |
| `make pnr CFG=<cfg> [PNR_UNITS=<names>]` | layout unit by unit (`syn/pnr_units.txt`) from the synthesized netlist, to a routed layout with timing at the slow (setup) and fast (hold) corner; `syn/pnr_report.py` prints cells, area, utilization, slacks, DRC and unrouted nets per unit |
| `make gl` (`gl-models`, `gl-xcheck`, `gl-test`) | gate-level checks of the `dashcam_lite` netlist of `make synth` (`GL_NETLIST` overrides it): cell models from Liberty with a self-check of the flops, X check from reset in Icarus, `smoke` on the netlist in Verilator; not in CI (doc/integration.rst, gate-level checks) |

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
status, counters and fault outputs, CA parity replay, one watchdog per DFI handshake condition,
refresh deadline, RAM and async FIFO parity, error injection), register block with statistics
counters and snapshots, init sequencer with write leveling, read gate and read data-eye training
against per-lane delay taps (refresh windows during training). Every test trains at bring-up
against seeded lane delays in the PHY model.

DDR4 write CRC (`DFI_CTRL.WR_CRC_EN`, off at reset; software sets MR2 A12): CRC-8 per byte lane,
the check-bit lane included, in UI 8 with UI 9 all ones, from a registered XOR tree in the DFI
write path; 10-UI write bursts placed 5 nCK apart on any DFI phase (a per-write slip, not rounded
up to whole core cycles); tWR, tWTR and the write-side turnarounds one core cycle longer with CRC
on; an injection register that inverts the CRC of the next N writes; ALERT_n pulses measured in nCK
and classified by width into glitch (counted, ignored), write CRC and CA parity (`ALERT_CLS`,
`ALERT_CNT`, `ALERT_STATUS`), with fault class `WRITE_CRC`. The retry of suspect writes from
retained write-data slots is specified (doc/units/safety.rst) and not built: a write-CRC alert
runs the CA-parity alert sequence and is reported as uncorrectable (known issues).

Measured results, with refresh on (tREFI of the timing set, up to 8 refreshes postponed and 8
pulled in, as firmware programs it). The performance tests (`stream_rd`, `idle_read_latency`,
`cam_mix`, `display_latency`) measure over a window of 8.5 tREFI that opens only once the refresh
of every rank is in steady state under the test's load (pulled-in credit spent; with five ports
saturating, the first REF forced by the postponement limit issued; the rule is in
`doc/testplan.rst`), and fail unless the window holds at least floor(8.5) - 1 = 7 REFs of every
rank; the table gives the REFs per rank. Every test trains at bring-up. Every figure is from the
runs of the CI lists (`.ci/run`) on this revision's RTL (a later commit connected a new input in
one unit bench), each with the command that measures it:

| figure | target | measured | REF in window (per rank) | make target |
|---|---|---|---|---|
| DFI read-slot use, one port streaming 256 B reads | >= 90 % | 59.69 % (MISS: port bound 62.5 %) | 8, 15 | `make test CFG=vision_main TEST=stream_rd SEED=1` |
| DFI read-slot use, two ports streaming 256 B reads | >= 90 % | 95.19 % | 8, 15 | `make test CFG=vision_main TEST=stream_rd SEED=1` |
| same, dashcam_lite (one port / two ports) | >= 90 % | 59.40 % (MISS, port bound) / 94.32 % | 8 / 8 | `make test CFG=dashcam_lite TEST=stream_rd SEED=1` |
| isolated read to an idle bank, first beat beyond tRCD + CL (median / worst) | <= 16 core cycles | 15 / 15 | 9, 8 | `make test CFG=vision_main TEST=idle_read_latency SEED=1` |
| same, dashcam_lite | <= 16 core cycles | 15 / 15 | 8 | `make test CFG=dashcam_lite TEST=idle_read_latency SEED=1` |
| DQ utilization, camera mix (firmware address map) | >= 70 % | 78.74 % | 9, 8 | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| row-hit rate, camera mix | | 78.14 % | 9, 8 | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| DQ utilization, camera mix with the reset address map (no map programming) | >= 70 % | 69.81 % (MISS; previous revision, window without the steady-state rule, not re-measured) | | `make test CFG=vision_main TEST=cam_mix SEED=3 PLUSARGS="+DV_MAP_RESET +DV_CAM_LAYOUT=0"` |
| display worst read latency, display at top QoS, five ports saturating, one refresh excepted | <= 250 core cycles | 57 (176 over all reads, 84 reads overlapping a refresh excepted; DQ 82.2 %) | 8, 8 | `make test CFG=vision_main TEST=display_latency SEED=1` |
| column commands to one bank with queued row hits (reads), refresh spans excluded | one per tCCD_L (2 core cycles) | one per 2 core cycles, no lost slot | | `make test CFG=vision_main TEST=col_rate SEED=1` |
| column commands over alternate bank groups, reads / writes, refresh spans excluded | one per core cycle (tCCD_S) | 1.00 / 1.00 (7,684 / 7,658 intervals, no lost slot) | | `make test CFG=vision_main TEST=col_rate SEED=1` |
| same, dashcam_lite: one bank / alternate bank groups, reads | one per 3 / one per 2 core cycles | met / MISS (no lost slot with a queued read; two slots without one) | | `make test CFG=dashcam_lite TEST=col_rate SEED=1` |
| write column commands with write CRC on, alternate bank groups (10-UI bursts, 5 nCK apart on the DFI phases), refresh spans excluded | one per 5 nCK (4 of 5 core cycles) | 0.80 per core cycle, mean distance 5.000 nCK over 7,315 distances; 10,220 bursts CRC-checked by the device model, 0 mismatches | | `make test CFG=vision_main TEST=wr_crc_rate SEED=1` |
| same, dashcam_lite | one per 5 nCK (2 of 5 core cycles) | 0.40 per core cycle, 5.000 nCK over 4,566 distances; 6,176 bursts, 0 mismatches | | `make test CFG=dashcam_lite TEST=wr_crc_rate SEED=1` |
| source grouping: row-hit rate FR-FCFS / grouping, mean same-source run | | 96.97 % / 96.97 %, run 1.00 -> 2.24 (cap 4; 82 runs reached the cap, none beyond it) | | `make test CFG=vision_main TEST=grouping SEED=1` |
| worst normal read under continuous writes (drain limits 16 writes, 64 cycles), reads overlapping a refresh excepted | within the bound of doc/units/txn.rst | 100 against 139 core cycles (32 without writes) | | `make test CFG=vision_main TEST=drain_read_wait SEED=1` |
| LOW port with a read reservation of 1.05 GB/s, other ports saturating (regulator on / off) | >= reservation | 1.615 / 1.230 GB/s | | `make test CFG=vision_main TEST=min_bw SEED=1` |
| read-modify-write, insertion to the merged write's grant / rate to open rows | about 28 cycles / one per 7 cycles (specification's estimate) | 32 / one per 8.56 cycles (MISS) | | `make test CFG=vision_main TEST=rmw_mix SEED=1` |
| patrol scrub pass of 64 granules under a steady port read load (`SCRUB_AGE_LIMIT` 256) | within the bound of doc/units/ecc.rst | 20,510 against 20,584 core cycles | | `make test CFG=vision_main TEST=scrub SEED=1` |
| training (write leveling, read gate, read eye; 128 taps each, all lanes in parallel) | every lane within one tap of the true delay | met on every lane, 8,174 core cycles from the start to the interrupt | | `make test CFG=vision_main TEST=training SEED=1` |

"One refresh excepted" is the requirement's: the bound applies to the display reads that overlap
no refresh (no REF between AR and the first R beat, and the AR not within tRFC after a REF); the
test prints the worst over all reads beside it. The one-port streaming target stays a known miss:
one 256-bit AXI port at 500 MHz carries at most 16 GB/s, 62.5 % of the 25.6 GB/s DQ peak, so one
port cannot reach 90 % of the read slots whatever the scheduler does; the two-port figure is the
scheduler's. The camera tests program the address map the way firmware would for their frame
placement (frames spread over both ranks and the bank bits by the XOR hash, 12 write slots for each
ISP port, write drain between 16 and 4 entries).

Verification status (this revision): `make regress` in the CI run: 90 top-level runs, 87 pass and 3
known failures; 27 unit runs, 26 pass and `safety_alert` seed 1 failed on the new
alert-classification input left unconnected in its bench (connected since; the bench passes seeds 1
and 2, run by `make utest UTEST=safety_alert`); `make formal` proves all nine harnesses by
k-induction (arbiters, age matrix, synchronous and asynchronous FIFO, return-buffer and write-slot
credits, tFAW window, minimum-bandwidth regulator); `make mutants` has not completed a whole pass
and is not a CI part (its rows and their state under Known issues, Verification); `make coverage`
fails its branch threshold and is not a CI part (known issues).

Synthesis and layout. `make synth CFG=dashcam_lite` of the previous revision's RTL (the same
scheduler path; this revision adds write CRC and the transaction scheduler's area change): 291,874
cells (44,444 flops), 39,849 um^2; worst setup slack before placement at the slow corner core_clk
+201.5 ps, aclk +506.7 / +520.8 ps, pclk +6,738.5 ps, 0 failing endpoints, with the crossings
bounded in the SDC (`syn/elb_cdc.tcl`). `make synth CFG=vision_main` of the restructured path has
not completed (known issues); the revision before the restructuring gave 1,378,978 cells and
core_clk -910.1 ps. Unit synthesis at vision_main (`syn/unit_synth.sh`, ASAP7 slow corner, no wires,
then OpenSTA at 2,500 ps): transaction scheduler 252,814 cells, worst setup slack +171.1 ps, 0
failing endpoints (worst path from the read pool through the column-grant pool read into the
last-served-source register); previous revision: command scheduler 56,577 cells, worst path 1,581
ps; bank machines 27,575 cells, 1,116 ps; ECC 49,668 cells, decode stages 759 and 794 ps. Layout
unit by unit (`make pnr CFG=dashcam_lite PNR_UNITS=<unit>`) on that `dashcam_lite` netlist, stock
OpenROAD flow, 400 / 500 / 100 MHz, slow corner for setup, fast corner for hold:

| unit | cells | area um^2 | utilization | worst setup slack (WC) | total negative slack | worst hold slack (BC) | DRC | unrouted nets | make target |
|---|---|---|---|---|---|---|---|---|---|
| port arbiter | 5,931 | 621.4 | 8.8 % | +98.8 ps | 0 | +37.4 ps | 0 | 0 | `make pnr CFG=dashcam_lite PNR_UNITS=port_arb` |
| interference monitor | 5,198 | 565.4 | 9.3 % | +1,020.5 ps | 0 | +33.1 ps | 0 | 0 | `make pnr CFG=dashcam_lite PNR_UNITS=intf_mon` |
| refresh | 3,729 | 340.6 | 5.0 % | +389.8 ps | 0 | +38.6 ps | 0 | 0 | `make pnr CFG=dashcam_lite PNR_UNITS=refresh` |
| power | 2,969 | 250.4 | 3.7 % | +1,281.4 ps | 0 | +40.3 ps | 0 | 0 | `make pnr CFG=dashcam_lite PNR_UNITS=power` |
| init (netlist two revisions ago) | 5,729 | 537.1 | 6 % | +685.7 ps | 0 | +38.2 ps | 0 | 0 | `make pnr CFG=dashcam_lite PNR_UNITS=init` |

The dies are sized by the units' port bits, so utilization is low. The other units are not laid
out yet (known issues).

CI time: `.ci/run` took 2,450 s on this machine's 8 cores while a vision_main synthesis and other
builds loaded it (lint, elab and builds 1,690 s, of which the vision_main Verilator lint 845 s and
its verilation 929 s; tests 652 s; unit tests 100 s; formal 8 s). On two cores it was not measured
on this revision (known issues).

## Known issues

Each line: what, and why. Tests that fail now are also in `dv/tests/known_fail.txt` or
`dv/unit/known_fail.txt`; they run in the regression without failing it.

Core clock, area and layout
- `make synth CFG=vision_main` has not been completed on this revision: it was started twice in
  this revision's work (on the previous revision, and with the transaction scheduler's change)
  and both runs were still in technology mapping when this revision was committed, on a machine
  loaded by parallel builds (a load average of 25 to 37 on 8 cores). Whether core_clk meets 400 MHz
  before placement with the restructured scheduler path is therefore not measured; the last
  completed figure is the revision before the restructuring, -910.1 ps. Unit synthesis
  (`syn/unit_synth.sh`, no wires, OpenSTA at 2,500 ps, inputs at the clock edge) puts the
  transaction scheduler at +171.1 ps (0 failing endpoints; -152.1 ps before this revision), the
  command scheduler, bank machines and ECC decode stages within the period (previous revision's
  unit runs, above).
- Transaction scheduler area at vision_main: 252,814 cells at unit synthesis against the
  architecture's 200,000 (416,028 two revisions ago, 309,432 on the previous one): pick entries
  42.0k, candidate extraction 34.9k, age matrices 25.0k, pick banks 16.4k, pool read ports 15.6k,
  ordering 15.1k. The next candidate now shows the candidate's age key and `hp`, row-hit counts are
  recounted only for the banks a cycle's events name, one extraction module serves both pools, and
  the row-grant pool read returns the row only.
- `make pnr CFG=dashcam_lite`: laid out so far, one unit at a time on the netlist of
  `make synth CFG=dashcam_lite` of the previous revision's RTL (that synthesis kept every unit of
  `syn/pnr_units.txt` as its own module): port arbiter, interference monitor, refresh and power
  units, each routed with 0 DRC and 0 unrouted nets and met at both corners (table above); init on an
  older netlist. The other units (ECC log and scrubber, bank machines, command scheduler,
  safety monitor, DFI interface, transaction scheduler, ECC, port, data buffers, registers; the
  largest about 58,000 cells, about two hours each) are not laid out, so the release check
  `make pnr` has not passed. Units changed by this revision (command scheduler, DFI interface,
  safety monitor, registers, transaction scheduler) need their layout
  again on a new netlist.
- Gate-level: `make gl-xcheck` passed on the `dashcam_lite` netlist two revisions ago (36
  control outputs, 169 bits, known from core cycle 64 to 256 after reset; Icarus compile 1,882 s);
  it was not run on this revision's or the previous revision's netlist. `make gl-test` (`smoke` on
  the netlist in Verilator) has not completed (verilation stopped after 27 minutes). The cell
  models have no ICG clock gate (Yosys cannot read its Liberty function); a netlist using one fails
  `gl-models`. Testbench probes of RTL internals (coverage, logs, the self-test error-position
  check of `bist_fail`) are left out of the gate-level build (`ELB_GL`). `s_axi_wready` is 1 on
  both ports after reset with no write address accepted (the W buffer accepts ahead of AW; not
  checked against the port specification).
- The clock-domain crossing constraints (`syn/elb_cdc.tcl`) were applied in the previous
  revision's `make synth CFG=dashcam_lite`, which met every clock (core_clk +201.5 ps, aclk
  +506.7 / +520.8 ps, pclk +6,738.5 ps before placement, 0 failing endpoints). Its worst core_clk
  path (depth 48) runs from the safety monitor's replay buffer through the data buffers and port 1
  back into the safety monitor's injection counter.
- `elb_port` (945 lines), `elb_regs_file` (890) and `elb_txn_sched` (850, of which about 140
  assertions) are above the coding standard's 600 lines, most of it
  declarations and port connections of submodules.

Performance
- One-port streaming reaches 59.69 % of the DFI read slots against 90 %: the port bound (above).
- Write CRC on: distances from a write are one core cycle longer even for a write placed without
  slip (up to R - 1 nCK more than needed), write to write in one bank group takes one cycle more
  than tCCD_L, and a write slipped onto the next cycle's row phase costs that cycle's row slot (one
  write in four at vision_main, one in two at dashcam_lite). The camera mix with CRC on
  (`make test CFG=vision_main TEST=cam_mix SEED=3 PLUSARGS=+DV_WR_CRC=1`, target 70 % of the data
  UIs) has not been run. `col_rate` assumes one column phase and BL8 and is not run with CRC on.
- Camera mix with the register reset map (no map programming) reached 69.81 % against 70 % on the
  previous revision (second attempt at the figure); not re-measured with the steady-state window.
- Read-modify-write misses the specification's estimate (32 against about 28 core cycles per RMW
  to an open row, one per 8.56 against one per 7 cycles with four in flight): `rmw_mix` fails in
  vision_main on those bounds only (every beat passes; the test compares with its earlier figures,
  26 and 6.5); dashcam_lite prints 32 and one per 8.97.
- `col_rate` (b) fails in `dashcam_lite`: two slots of the window had no read queued (at least 10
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
  is T + 4 (`drain_read_wait` still checks T + 3, with margin). Source grouping lost its
  look-ahead: the mean same-source run is 2.22 against 2.74 before (cap 4).
- Command scheduler: conservative around maintenance commands (a maintenance grant waits for the
  whole rank to be idle; bank commands wait three cycles after a maintenance command of their
  rank); the picks run beside the maintenance arbitration, so a maintenance grant leaves the column
  slot empty when the column winner is to its ranks; the RDA/WRA-to-ACT bound may be up to two
  cycles longer than DDR4 needs; the training MPR read loads no column timer. The order module is
  27,179 cells at vision_main (it compares the full key width, of which 8 bits vary).
- Performance windows wait for steady-state refresh (`doc/testplan.rst`): about 8 tREFI of load to
  spend the pull-in credit, about 16 with five ports saturating, so those tests run two to three
  times as many cycles; the steady state is judged from the device side, and a load whose debt
  keeps rising after the window opens fails on its REF count.
- `min_bw` fails in dashcam_lite: the 8-entry read pool is full in about 40 % of the cycles under
  that traffic, so the regulator guarantee's load condition holds in 59 % of the window, below the
  test's 95 % guard (the guarantee held over every load run).
- The minimum-bandwidth guarantee is stated only for every enabled rate at most WINDOW / NP;
  `RD_HP_RESERVE` at or above the read-pool size acts as the pool size minus one (not tested).
- Single-beat AXI bursts run at 80 % of the aclk rate (one granule per core cycle into the pool);
  data buffers forward at most once every two core cycles.

Function
- Address firewall: a denied write granule takes a write-data slot and the SRAM write port before
  it is dropped; denied reads are answered one granule at a time through the decode-error path; a
  region change while a burst is split can divide the burst between the old and the new table
  (not tested: the tests change regions only with the ports idle); the APB access's `pprot` is not
  checked (the locks protect the table after boot); `FAULT_CNT[FIREWALL]` counts one event per port
  and cycle while `FW_CNT` counts every denied granule; the firewall interrupt is the fault-class
  interrupt. No legal AXI burst crosses a 4 KB boundary, so the coverage bins of a burst over
  several regions stay empty; the order of violations within one core cycle is not observed by
  `firewall`. A denied exclusive write reached the fault output at exactly the bound (9 cycles).
- Read-modify-write: an uncorrectable read inside a read-modify-write poisons the granule and
  raises ECC_UE, but the write's B response was already OKAY (writes are posted). A
  read-modify-write whose read is declared lost by the DFI read watchdog leaves its write pending
  until software re-initializes; a scrub read inside a CA parity alert window can report its
  result twice (not run). RMW reads and write-backs are counted in the statistics and the
  interference monitor of the port they serve; scrub reads in those of port 0.
- Write-back of corrected data queues four granules: a corrected read arriving while all four are
  in use is not written back (counted in WB_DROP_CNT, which may lag a drop by a few cycles).
- Patrol scrubber: with `SCRUB_AGE_LIMIT` = 0 (reset) a scrub read may wait indefinitely under a
  steady port read load; with a limit the pass bound holds only while high-priority reads do not
  keep the read pool's reserve full, and it takes the pool's worst service time as measured by the
  test; an escalated scrub read holds back port reads, high-priority ones included, for up to two
  cycles. Scrub reads wake ranks from power-down and self-refresh.
- Training trains the first enabled rank only (the PHY's taps are per byte lane); the sweeps are
  serial and fixed; a CA parity alert during training is not handled (training fails with
  FAULT_STATUS.INIT after a time-out). Refresh windows during training close as soon as nothing
  is owed; they are tested directly only against a stand-in refresh source (`init_train`).
- Safety monitor: with CA parity enabled a read's data is held until its command leaves the alert
  window; after an uncorrectable stop, requests not yet issued wait until software starts init
  again; `dfi_init_complete`, the controller update and the PHY update are each still timed twice
  (the init or refresh unit and the safety watchdogs). An AW or AR async-FIFO parity error is
  answered as a decode error with the ID and length as read. Async-FIFO parity errors of several
  ports in one cycle count once. `fault_detect` checks B and R async FIFO parity only without
  backpressure.
- Write CRC has no retry yet: every write-CRC pulse runs the CA-parity alert sequence (stop, PREA,
  MR5, replay of the alert window) and is reported as uncorrectable `WRITE_CRC`; a suspect write is
  re-issued only if it is still inside `ALERT_WINDOW`, whose reset value (12) does not cover a
  write-CRC alert (`wr_crc_inject` programs 18 in `dashcam_lite`). A CRC pulse that overlaps a
  parity pulse is one long pulse on the wire and is reported as CA parity only; a CRC pulse during
  a replay counts toward `RETRY_MAX`. With DM and CRC both on, DDR4 needs tWR_CRC_DM and
  tWTR_CRC_DM (6 nCK longer at DDR4-3200) while the controller adds one core cycle (4 nCK), so
  software programs the longer values or turns DM off (the firmware model turns DM off).
- A second init start relies on the software precondition of doc/units/init.rst ("Second start").
  Quiesce needs every aclk running while it is entered and left; `qactive` stays high while
  refresh runs outside self-refresh. A reset of the core domain alone while AXI bursts are in
  flight loses those bursts.
- A multi-granule exclusive write needs `PORT_CFG.WR_QUOTA` of at least its granules; a FIXED
  exclusive of more than one beat answers OKAY without reservation.
- The drain limits `SCHED_DRAIN.MAX_WRITES` and `RD_WAIT` reset to 0 (off); firmware programs them.

Verification
- Coverage below target: `make coverage` fails and is not a CI part. Report of the previous
  revision (36 CI runs of both configurations and 9 dashcam_lite runs; no unit-testbench data),
  not re-measured on this revision: 95.79 % of lines, 88.63 % of branches (target 90 %), assertion
  code excluded; units below 90 %: ecc (89.3 % branches), init (85.5 %), power (85.3 % lines,
  75.4 % branches), refresh (78.4 % / 68.0 %), regs (80.7 % branches), safety (86.1 % branches).
  Cover points: 391 of 579 bins hit, all five race bins; 74 misses listed with reasons in
  `dv/cov/known_miss.txt`, 114 neither hit nor listed; this revision adds the write-CRC bins
  (`cg_crc_wr`, `cg_crc_alert`, their misses listed). Branches are Verilator's line-coverage points
  of if/else arms, case items and conditional-operator arms. Build cost of coverage: +21 % CPU to
  build, +16 % to run.
- Planted faults: `make mutants` is not a CI part yet. Rows are located by their old text within 150
  lines of the recorded line (a context column picks among equal lines); a fault on a continuation
  line sits behind the run-time select, so no row needs a build of its own; rows of type `eqy:` are
  proved by eqy (`dv/mutants/eqy/`: the command grant module and the DFI write path, each harness
  also shown to fail on an output-changing fault). Of the 30 rows (seed 20261219): m21 and m30
  proved equivalent by eqy; m25 and m28 waived by inspection (eqy cannot reach behind the R async
  FIFO or use the scrub-port contract); every other row names the test that kills it, among them the
  new unit testbench `safety_alert` (the alert sequencer, written from doc/units/safety.rst: m10,
  m12), the self-test error positions per step of `bist_fail` (m16, now specified in
  doc/units/ecc.rst), `TRAIN_EYE` of lanes beyond the configuration reading 0 in `training` (m29,
  now specified in doc/units/init.rst), `ecc_writeback` (m23) and seed 2 of the `cmd_sched` bench
  (m26). Each of those rows was run against its fault during this revision (by hand or in partial
  runner passes; m25 and m27 had not finished their run); a whole `make mutants` in one pass has not
  completed on this revision (a run as a CI part was still building its copies after 50 minutes on
  eight loaded cores and was not waited for), and `safety_alert`, the bench of m10 and m12, needed
  the alert-classification input connected after that run.
- Formal: the tFAW proof assumes tFAW constant after reset and at most 15 core cycles (the shipped
  configurations program 9 and 14); the credit and tFAW proofs need harness invariants over the
  modules' internal state, asserted in every cycle.
- `txn_sched` unit testbench: timing rule 2 (the candidate two cycles after a column grant shows the
  next entry it showed before, unless the pick's order changed) is not checked for a grant whose
  bank holds an entry with an age flag undecided in the three cycles before the grant.
- The unit testbench `safety_flt` does not connect the new `prog_ue_i` input of `elb_safety_flt`.
- Unit-testbench authorship: the port arbiter's (`port_arb`), the scrubber's (`ecc_scrub`), the
  `counters` test and the error-log section of `ecc_error` were written by the designers of those
  units, from their specifications; the other tests of those units by others.
- Statistics counters: saturation is not exercised in simulation (32-bit counters); the read
  latency histogram counts core-side latency, the AXI latency is up to 21 core cycles longer.
- CI on two cores: not measured. `.ci/run` pinned to two cores (`taskset`) on a machine at a load
  average of 25 to 35 was stopped after 69 minutes in its first part: vision_main Verilator lint
  1,131 s (314 s of CPU), slang 64 s, elab 439 s, verilation 1,260 s, C++ compile 52 of 547 files
  when stopped; dashcam_lite lint 95 s, slang 56 s, elab 106 s, verilation 151 s. The savings not yet
  made: one Verilator elaboration of vision_main for lint and the simulator, no coverage
  instrumentation for the runs that do not feed `make coverage`, -O0 for the builds of short tests.
