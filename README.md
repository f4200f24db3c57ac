# Elbe-DDRC

A six-port AXI4 DDR4 memory controller IP in SystemVerilog for a camera and vision SoC: one 64-bit
DDR4 channel with sideband SECDED ECC (72 bits on DQ), two ranks of sixteen banks, a two-level
scheduler over 96 queued requests, a DFI 1:4 PHY interface, 25.6 GB/s peak at a 400 MHz core clock.

```
 aclk[p]            |                      core_clk (400 MHz)                               | DFI 1:4
 AXI4 p --> elb_port[p] ----> elb_port_arb --> elb_txn_sched --> elb_bank_ctrl --> elb_cmd_sched --> elb_safety --> elb_dfi_if <--> PHY
            async FIFOs,      QoS classes,     64 rd + 32 wr     32 bank           two-stage pick:   replay buffer,  phases, CA parity,
            split, map,       regulators,      pools, indexed    machines,         1 row + 1 col     command mux,    wrdata path,
            excl monitor      WRR, boost       candidates,       page policy,      per cycle,        watchdogs,      rddata align
            slots, ROB        elb_intf_mon     grouping, drain   idle-bank close   rank/BG timing    fault outputs
                          <--- elb_dbuf (write data SRAM, return buffers) <--- elb_ecc (SECDED, address folding, RMW merge, write-back, scrubber, error log, boot self-test)
 pclk: APB4 --> elb_regs (register file, shadowed timing, nCK conversion, statistics counters)
 maintenance into elb_cmd_sched: elb_init (power-up, MRS, ZQCL, training), elb_refresh (REF, ZQCS, DFI updates), elb_power (PD, SR, Q-channel)
```

## Contents

| folder | what |
|---|---|
| `rtl/` | the design: a folder per unit, `pkg/` (configuration struct, structs), `common/` (cells), `top/`; file list `rtl/elb_ddrc.f` |
| `dv/` | testbench: agents, reference model, scoreboard, memory model, tests, unit testbenches, coverage, a formal harness |
| `doc/` | specification (reStructuredText): architecture, units, registers, integration, test plan |
| `syn/` | SDC, OpenROAD flow settings, ASAP7 macro simulation models, elaboration check |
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

    make lint regress elab

`.ci/run` installs what it uses and runs it as `make -j regress-build lint elab` (every simulator
and unit testbench built beside lint and elab under one jobserver) followed by `make regress`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both configurations, Verible format check |
| `make test CFG=<cfg> TEST=<test> SEED=<n>` | one top-level test, e.g. `make test CFG=vision_main TEST=cam_mix SEED=3` |
| `make regress-build` | every simulator and unit testbench the CI lists need, in one `make -j` (jobserver) |
| `make regress` | the CI lists: top-level tests `dv/tests/ci_tests.txt` (both configurations, fixed seeds), then unit testbenches `dv/unit/unit_tests.txt` |
| `make regress-long` | further seeds (`dv/tests/long_tests.txt`, `dv/unit/unit_tests_long.txt`) and the device model's self-test; not in CI |
| `make utest UTEST=<name> SEED=<n>` | one unit testbench in `dv/unit/<name>/` |
| `make elab` | Yosys `read_slang` of the whole design per configuration: no latch, loop, undriven or multiply driven net |
| `make coverage` | the covergroups over a test list (`COV_LIST`, default the CI list) with Verilator's user coverage; prints every cover point's bins hit and missed; not in CI |
| `make synth CFG=<cfg>`, `make pnr CFG=<cfg>` | ASAP7 synthesis, place and route (OpenROAD flow) |
| `make gl` (`gl-models`, `gl-xcheck`, `gl-test`) | gate-level checks of the `dashcam_lite` netlist of `make synth` (`GL_NETLIST` overrides it): cell models from Liberty with a self-check of the flops, X check from reset in Icarus, `smoke` on the netlist in Verilator; not in CI (doc/integration.rst, gate-level checks) |

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, OpenROAD flow
scripts with ASAP7 (see `doc/integration.rst`).

## Features and status

Built and running end to end at the top level in both configurations: port front end (AXI4
slave, async FIFOs with parity and marking of the affected data, burst split, write-slot and
return-buffer reservation, exclusive monitor for every burst the AXI exclusive rules allow, SLVERR
for decode errors, uncorrectable data, read timeouts and lost reads, Q-channel accept hold), address
mapper with a recommended DDR4 reset map, port arbiter with QoS classes, minimum-bandwidth
regulators and the interference monitor, transaction scheduler in index form (per-bank candidates
as entry indices, pool reads for the granted commands, source grouping with a cap and the FR-FCFS
baseline, drain runs limited by writes per run and read wait), bank machines (open, closed and
adaptive page policy, idle-bank close for a timing apply or a power-state request), two-stage
command scheduler, DFI interface with ODT per target rank, data buffers, SECDED datapath with
address folding, locked read-modify-write of partial writes (poison on an uncorrectable read),
write-back of corrected data, patrol scrubber, error log (first and last record, class counts,
interrupts) and a boot self-test with a failure injection, refresh with postponement and pull-in
counted from the power-up ZQCL, ZQCS and DFI update windows, power-down, self-refresh with the DFI
low-power handshake and SoC quiesce, safety monitor (fault status, counters and fault outputs, CA
parity replay, one watchdog per DFI handshake condition, refresh deadline, RAM and async FIFO
parity, error injection), register block with statistics counters and snapshots, init sequencer
with write leveling, read gate and read data-eye training against per-lane delay taps (refresh
windows during training). Every test trains at bring-up against seeded lane delays in the PHY
model.

Measured results, with refresh on (tREFI of the timing set, up to 8 refreshes postponed and 8
pulled in), each over a window of 8.5 tREFI that the test prints with its REF and ACT counts (the
REF count of the window is in the table: with 8 pull-ins and 8 postponements a window of 8.5 tREFI
may hold none); every test trains at bring-up; every figure names the command that measured it
(from the runs of the CI lists on this revision, or the command named):

| figure | target | measured | REF in window | make target |
|---|---|---|---|---|
| DFI read-slot use, one port streaming 256 B reads | >= 90 % | 62.50 % (MISS: port bound 62.5 %) | 0 of 17 due | `make test CFG=vision_main TEST=stream_rd SEED=1` |
| DFI read-slot use, two ports streaming 256 B reads | >= 90 % | 93.88 % | 19 of 17 due | `make test CFG=vision_main TEST=stream_rd SEED=1` |
| same, dashcam_lite (one port / two ports) | >= 90 % | 60.12 % (MISS, port bound) / 94.89 % | 7 / 8 of 8.5 due | `make test CFG=dashcam_lite TEST=stream_rd SEED=1` |
| isolated read to an idle bank, first beat beyond tRCD + CL (median / worst) | <= 16 core cycles | 13 / 13 | 9 | `make test CFG=vision_main TEST=idle_read_latency SEED=1` |
| same, dashcam_lite | <= 16 core cycles | 13 / 13 | 6 | `make test CFG=dashcam_lite TEST=idle_read_latency SEED=1` |
| DQ utilization, camera mix (firmware address map) | >= 70 % | 80.36 % | 12 of 17 due | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| row-hit rate, camera mix | | 78.01 % | 12 | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| DQ utilization, camera mix with the reset address map (no map programming) | >= 70 % | 69.81 % (MISS) | 12 of 17 due | `make test CFG=vision_main TEST=cam_mix SEED=3 PLUSARGS="+DV_MAP_RESET +DV_CAM_LAYOUT=0"` |
| display worst read latency, display at top QoS, five ports saturating, one refresh excepted | <= 250 core cycles | 60 (60 over all reads; DQ 86.8 %) | 0 of 17 due | `make test CFG=vision_main TEST=display_latency SEED=1` |
| same, no refresh pulled in (so that the window carries refreshes) | <= 250 core cycles | 62 (160 over all reads, 15 reads overlapping a refresh excepted; DQ 87.0 %) | 3 of 17 due | `make test CFG=vision_main TEST=display_latency SEED=1 PLUSARGS=+DV_REF_PULLIN=0` |
| source grouping: row-hit rate FR-FCFS / grouping, mean same-source run | | 96.97 % / 96.97 %, run 1.00 -> 2.74 (cap 4) | 12 (whole run) | `make test CFG=vision_main TEST=grouping SEED=1` |
| worst normal read under continuous writes (drain limits 16 writes, 64 cycles), reads overlapping a refresh excepted | within the bound of doc/units/txn.rst | 94 against 139 core cycles (32 without writes; 11 reads overlapping a refresh excepted) | | `make test CFG=vision_main TEST=drain_read_wait SEED=1` |
| LOW port with a read reservation of 1.05 GB/s, other ports saturating (regulator on / off) | >= reservation | 1.737 / 1.375 GB/s | 52 (whole run) | `make test CFG=vision_main TEST=min_bw SEED=1` |
| read-modify-write, insertion to the merged write's grant / rate to open rows | about 26 cycles / one per 6.5 cycles (specification's estimate) | 29 / one per 7.84 cycles (MISS) | | `make test CFG=vision_main TEST=rmw_mix SEED=1` |
| training (write leveling, read gate, read eye; 128 taps each, all lanes in parallel) | every lane within one tap of the true delay | met on every lane, 8,174 core cycles from the start to the interrupt | | `make test CFG=vision_main TEST=training SEED=1` |
| back-to-back column commands to alternate bank groups at tCCD_S | one per core cycle | 8000 in 8000 cycles | | `make utest UTEST=cmd_sched SEED=1` |

"One refresh excepted" is the requirement's: the bound applies to the display reads that overlap
no refresh (no REF between AR and the first R beat, and the AR not within tRFC after a REF); the
test prints the worst over all reads beside it. The one-port streaming target stays a known miss:
one 256-bit AXI port at 500 MHz carries at most 16 GB/s, 62.5 % of the 25.6 GB/s DQ peak, so one
port cannot reach 90 % of the read slots whatever the scheduler does; the two-port figure is the
scheduler's. The camera tests program the address map the way firmware would for their frame
placement (frames spread over both ranks and the bank bits by the XOR hash, 12 write slots for each
ISP port, write drain between 16 and 4 entries).

Synthesis (`make synth CFG=dashcam_lite`, stock OpenROAD flow on ASAP7, this revision): 302,632
cells, 41,927 flops, 39,811 um^2, 19 minutes on a loaded machine; worst setup slack at the slow
corner before placement (no wires) +224.4 ps on core_clk, +630.9 ps on aclk, no failing endpoint.
Cells per unit: ports 35,972 and 35,955, registers 58,345, data buffers 54,721, transaction
scheduler 30,601, ECC 22,940, DFI interface 14,594, safety 14,391, command scheduler 10,452, bank
machines 5,776, port arbiter 4,411, interference monitor 4,015, init 3,391. The worst core_clk path
(55 cells) runs from the command scheduler's column grant through the transaction scheduler's
candidate and the bank machines back into the command scheduler's row-precharge grant.
`make synth CFG=vision_main` (same flow, this revision): completes in 70 minutes; 1,378,978 cells,
158,460 flops, 85 macros, 185,171 um^2; worst setup slack before placement -910.1 ps on core_clk
(MISS, 6,048 failing endpoints), +529.2 ps on aclk. Cells per unit: ports about 87,000 each (six),
transaction scheduler 416,028, data buffers 111,088, registers 103,417, command scheduler 53,809,
ECC 39,016, interference monitor 32,493, safety 24,838, DFI interface 23,431, bank machines 20,451.
The failing groups: the loop from the command scheduler's column grant through the transaction
scheduler's candidate and the bank machines into the command scheduler's row-precharge grant and
order matrix (-910.1 ps, 66 cells), the ECC decoder into the return buffers' RAM macros (-699.2
ps), the read pick's stage 2 in the candidate registers (-568.6 ps). Per unit with flops, from the
scheduler branch's run before the ECC read-modify-write, training and safety changes joined
(1,339,739 cells, core_clk -773.9 ps, 7,273 s on a loaded machine; cells / flops): ports 516,289 /
84,504 (six), transaction scheduler 411,451 / 17,516, data buffers 109,889 / 16,106, registers
101,295 / 15,388, command scheduler 55,635 / 2,175, interference monitor 32,493 / 3,857, safety
24,269 / 2,777, DFI interface 21,816 / 3,708, bank machines 21,671 / 1,215, ECC 18,015 / 2,324, port
arbiter 13,399 / 1,356, refresh 3,847 / 425, power 2,402 / 342, init 982 / 67.

CI time: `.ci/run` took 505 s on this machine's 8 cores while a vision_main synthesis ran beside it
(`make lint regress elab`: builds, lint and elab 306 s, then 80 top-level runs, of which 78 pass and
2 are known failures, and 20 unit runs). On two cores (`taskset -c 0,1`, empty HOME, from a clean
clone, with a synthesis running elsewhere on the machine) it took 29.0 minutes: builds, lint and
elab 1,116 s, tests 624 s; 54 CPU minutes in all.

## Known issues

Each line: what, and why. Tests that fail now are also in `dv/tests/known_fail.txt` or
`dv/unit/known_fail.txt`; they run in the regression without failing it.

- `make synth CFG=vision_main` misses core_clk: -910.1 ps before placement on this revision
  (-773.9 ps on the scheduler branch; second attempt at this clock, the first did not complete).
  The fixes are register stages in the column-grant to candidate to bank-machine to command-pick
  loop and in the read pick's stage 2 (each a cycle that the specifications of the transaction
  scheduler, bank machines and command scheduler must take first), and in the ECC decoder's path
  into the return buffers' macros.
- Transaction scheduler area at vision_main: 416,028 cells (411,451 on the scheduler branch), of
  which about 130,000 are the per-bank candidate bit reads (time stamp and five bits read by index
  from 96 entries for 32 banks) and about 125,000 the two picks; the index form keeps payloads out,
  but the per-bank reads and the per-entry bank selects still scale as entries x banks x
  (time-stamp width + 5). Splitting the pick into per-entry and per-bank modules made it map (each
  in seconds) at the cost of sharing.
- Gate-level sign-off of dashcam_lite is not complete. On the synthesized netlist of this
  revision (302,632 cells, hierarchical) `gl-models` passes (192 cell models, 23 sequential cells
  checked against their Liberty groups, 13,736 checks) and the X check passes (36 control
  outputs, 169 bits, known from core cycle 64 to 256 after reset release; Icarus compile 1,882 s,
  run 85 s, on a machine loaded about 19 on 8 cores). `gl-test` (smoke on the netlist) has not
  run: Verilator had not finished verilating the netlist after 27 minutes (14.5 CPU minutes,
  3.1 GB), and the C++ build would follow.
- The gate-level build leaves out the testbench's probes of RTL-internal signals (fault and
  controller-event coverage, read-insertion, arbiter and ECC read-modify-write logs); tests that
  read these logs cannot run on the netlist.
- Cell models: Yosys cannot model the ICG clock gates of the SEQ library from their Liberty
  function, so a netlist that uses one fails `gl-models` (the dashcam_lite netlist uses none).
- `make pnr` has not been run: dashcam_lite has 302,632 cells, past the 40,000 at which the layout
  goes unit by unit, and that unit-by-unit flow does not exist yet.
- One-port streaming reaches 62.50 % of the DFI read slots against 90 %: the port bound (above).
- Performance windows without refresh: after bring-up the idle ranks pull in up to 8 refreshes,
  and under a saturating load a normal refresh waits up to the postponement limit, so a window of
  8.5 tREFI may hold no REF: `stream_rd` (one port) and `display_latency` hold none in theirs
  (legal for DDR4), so those two figures carry no refresh cost; the table gives the display figure
  with pull-in off beside it.
- Camera mix with the register reset map (no map programming) reaches 69.81 % against 70 % with
  refresh on (second attempt at the figure; 68.63 % before); with the firmware map 80.36 %.
  `cam_mix` prints one map per run (the reset map by plusarg).
- Read-modify-write misses the specification's estimate (29 against about 26 core cycles per RMW
  to an open row, one per 7.84 against one per 6.5 cycles with four in flight): `rmw_mix` fails in
  vision_main on those bounds only (every beat passes); dashcam_lite prints 29 and one per 8.53.
- Read-modify-write: an uncorrectable read inside a read-modify-write poisons the granule and
  raises ECC_UE, but the write's B response was already OKAY (writes are posted).
- Write-back of corrected data holds one granule at a time: a corrected read arriving while it is
  busy is not written back (counted in WB_DROP_CNT); a later read or scrub pass corrects it.
- A read-modify-write whose read is declared lost by the DFI read watchdog leaves its write pending
  until software re-initializes; a scrub read inside a CA parity alert window can report its
  result twice (the scrubber's counts then differ by one; not run).
- Read-modify-write reads and write-backs are counted in the per-port statistics and the
  interference monitor of the port they serve; scrub reads in those of port 0.
- Under a steady port read load a scrub read may wait indefinitely (lowest priority, best effort);
  the programmed interval is a minimum spacing, not a guarantee. Scrub reads wake ranks from
  power-down and self-refresh.
- Training trains the first enabled rank only (the PHY's taps are per byte lane, so every rank
  uses them); the sweeps are serial and fixed (3 steps x 128 taps, one MPR read in flight, no early
  end); a CA parity alert during training is not handled (an MPR read lost that way times out and
  training fails with FAULT_STATUS.INIT).
- Refresh windows during training close as soon as nothing is owed, so training issues about one
  REF per tREFI and pulls in none; each window leaves MPR or write-leveling mode for the REF
  (datasheets disagree on REF in MPR mode) at two MRS and tMOD per window; the windows are tested
  directly only against a stand-in refresh source (`init_train`); at the top `refresh` counts the
  REFs per rank during training. A training fault ends in ERROR with refresh stopped until the next
  init.
- `min_bw` fails in dashcam_lite: the 8-entry read pool is full in about 40 % of the cycles under
  that traffic, so the regulator guarantee's load condition holds in 59 % of the window, below the
  test's 95 % guard (the guarantee held over every load run).
- The minimum-bandwidth guarantee is stated only for every enabled rate at most WINDOW / NP (the
  top regulator level is round-robin among the ports holding tokens); `RD_HP_RESERVE` at or above
  the read-pool size acts as the pool size minus one; no test programs such a value.
- A multi-granule exclusive write needs `PORT_CFG.WR_QUOTA` of at least its granules (2 in
  vision_main, 4 in dashcam_lite); a FIXED exclusive of more than one beat answers OKAY without
  reservation.
- `interference` compares the monitor's counts as sums over phases, not window by window (the
  test finds the window edge only to within an eighth of a window); the boost changes the raster
  port's row-hit rate by under a point on that traffic.
- Source grouping shows no row-hit gain over FR-FCFS on the `grouping` test's traffic (every
  source's stream is all row hits there); dashcam_lite runs `grouping` with a cap of 1.
- The drain limits `SCHED_DRAIN.MAX_WRITES` and `RD_WAIT` reset to 0 (off): with the reset values,
  reads below high priority wait for the promotion timer while writers hold the write pool above
  the low watermark; firmware programs the limits. `drain_read_wait` excepts reads that overlap a
  refresh (the bound's precondition).
- Safety monitor: with CA parity enabled a read's data is held until its command leaves the alert
  window; after an uncorrectable stop, requests not yet issued wait until software starts init
  again. `dfi_init_complete` is still timed twice (the init sequencer's INIT_TIMEOUT and the INIT
  watchdog). An AW or AR async-FIFO parity error is answered as a decode error with the ID and
  length as read (a corrupted length misplaces later W beats; the uncorrectable fault tells the
  SoC). Async-FIFO parity errors of several ports in one cycle count once.
- `fault_detect` checks B and R async FIFO parity only without backpressure (the parity is checked
  when the entry is shown, before the handshake the bound counts from).
- A second init start relies on the software precondition of doc/units/init.rst, "Second start"
  (traffic stopped, banks closed).
- Quiesce needs every aclk running while it is entered and left; `qactive` stays high while
  refresh runs outside self-refresh.
- Command scheduler: conservative around maintenance commands (a maintenance grant waits for the
  whole rank to be idle; bank commands wait three cycles after a maintenance command of their
  rank); the RDA/WRA-to-ACT bound may be up to two cycles longer than DDR4 needs; the training MPR
  read loads no column timer (the sequencer waits for each burst). The isolated-read path takes
  one cycle more than the architecture's budget line for the command pick (measured total 13
  beyond tRCD + CL, target 16).
- `elb_txn_sched` is 1,004 lines, above the coding standard's 600, though most of it is
  declarations and port connections of its submodules (its own logic is the time stamp, the
  retirement decode, per-entry eligibility and the insertion muxes of internal requests).
- Statistics counters: saturation is not exercised in simulation (32-bit counters); the read
  latency histogram counts core-side latency, the AXI latency is up to 21 core cycles longer.
- A reset of the core domain alone while AXI bursts are in flight loses those bursts (no
  per-port flush handshake).
- Single-beat AXI bursts run at 80 % of the aclk rate (one granule per core cycle into the pool);
  every other burst runs at one beat per aclk.
- Data buffers: at most one forward from the write data SRAM every two core cycles.
- Unit-testbench authorship: the port arbiter's unit testbench (`port_arb`), the scrubber's
  (`ecc_scrub`) and the `counters` test and the error-log section of `ecc_error` were written by
  the designers of those units, from their specifications; the other tests of those units were
  written by others.
- CI time on two cores: 29.0 minutes against the aim of ten (above); the simulator builds
  (vision_main's Verilator C++ compile above all), lint and elab take 18.6 minutes of it, so the
  aim needs a cheaper build (a lower optimization level for the CI simulators, or vision_main
  linted once instead of built and linted), not a shorter test list alone.
- Coverage: `make coverage` is not a CI target and was not run on this revision (the new ECC and
  detector cover points have no counts yet); the 90 % line and branch coverage, formal and mutation
  targets are not set up (one SymbiYosys harness, `dv/formal/arb_min_bw`, proves the regulator's
  assertions and has no make target).
