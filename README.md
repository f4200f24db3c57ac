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
| `dv/` | testbench: agents, reference model, scoreboard, memory model, tests, unit testbenches, coverage, formal harnesses, planted faults |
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

    make lint regress elab coverage

`.ci/run` installs what it uses and runs it as `make -j regress-build lint elab` (every simulator
and unit testbench built beside lint and elab under one jobserver) followed by `make regress`,
`make formal` and `make mutants`.
`.ci/run` installs what it uses and runs it in timed parts: `make -j lint elab regress-build`
(every simulator and unit testbench built beside lint and elab under one jobserver), then
`make regress` and `make coverage`. Every simulator is built with Verilator's line and user
coverage, so the test runs are the coverage runs. `make elab` needs `FLOW_HOME` (the OpenROAD
flow folder: the ASAP7 Liberty files of the clock gate and the RAM macros are its black boxes)
and fails with a message when it is not set.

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
| `make formal` | SymbiYosys proofs by k-induction of `dv/formal/` (arbiters, age matrix, FIFOs, credit counters, tFAW window, minimum-bandwidth regulator); one line per proof, fails on any proof not PASS |
| `make mutants` | the 30 planted one-line faults of `dv/mutants/mutants.txt` against their tests (one build per test binary, each fault behind a run-time select); fails on an error row or an unwaived survivor |
| `make coverage` | after `make regress`: line and branch coverage of `rtl/` per unit and whole (at least 90 %, exclusions in `dv/cov/exclusions.txt`) and every cover point's bins (misses listed in `dv/cov/known_miss.txt`), from the data files of the CI runs |
| `make synth CFG=<cfg>`, `make pnr CFG=<cfg>` | ASAP7 synthesis, place and route (OpenROAD flow) |
| `make gl` (`gl-models`, `gl-xcheck`, `gl-test`) | gate-level checks of the `dashcam_lite` netlist of `make synth` (`GL_NETLIST` overrides it): cell models from Liberty with a self-check of the flops, X check from reset in Icarus, `smoke` on the netlist in Verilator; not in CI (doc/integration.rst, gate-level checks) |

Tools: Verilator 5.052, slang 11, Yosys 0.69 with read_slang, Verible, SymbiYosys, OpenROAD flow
scripts with ASAP7 (see `doc/integration.rst`).

## Features and status

Built and running end to end at the top level in both configurations: port front end (AXI4
slave, async FIFOs with parity and marking of the affected data, burst split, write-slot and
return-buffer reservation, exclusive monitor for every burst the AXI exclusive rules allow, SLVERR
for decode errors, uncorrectable data, read timeouts and lost reads, Q-channel accept hold, address
firewall of 16 / 8 regions with per-port read and write permission, secure-only regions, locks and
a violation log), address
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
pulled in, as firmware programs it). The performance tests (`stream_rd`, `idle_read_latency`,
`cam_mix`, `display_latency`) measure over a window of 8.5 tREFI that opens only once the refresh
of every rank is in steady state under the test's load (pulled-in credit spent or kept full; with
five ports saturating, the first REF forced by the postponement limit issued; the rule is in
`doc/testplan.rst`), and fail unless the window holds at least floor(8.5) - 1 = 7 REFs of every
rank; the table gives the REFs per rank. Every test trains at bring-up; every figure names the
command that measured it (from the runs of the CI lists on this revision, or the command named):

| figure | target | measured | REF in window (per rank) | make target |
|---|---|---|---|---|
| DFI read-slot use, one port streaming 256 B reads | >= 90 % | 62.50 % (MISS: port bound 62.5 %) | 0 of 17 due | `make test CFG=vision_main TEST=stream_rd SEED=1` |
| DFI read-slot use, two ports streaming 256 B reads | >= 90 % | 93.88 % | 19 of 17 due | `make test CFG=vision_main TEST=stream_rd SEED=1` |
| same, dashcam_lite (one port / two ports) | >= 90 % | 60.12 % (MISS, port bound) / 94.89 % | 7 / 8 of 8.5 due | `make test CFG=dashcam_lite TEST=stream_rd SEED=1` |
| isolated read to an idle bank, first beat beyond tRCD + CL (median / worst) | <= 16 core cycles | 14 / 14 | 9 | `make test CFG=vision_main TEST=idle_read_latency SEED=1` |
| same, dashcam_lite | <= 16 core cycles | 13 / 14 | 6 | `make test CFG=dashcam_lite TEST=idle_read_latency SEED=1` |
| DQ utilization, camera mix (firmware address map) | >= 70 % | 80.36 % | 12 of 17 due | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| row-hit rate, camera mix | | 78.01 % | 12 | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| DQ utilization, camera mix with the reset address map (no map programming) | >= 70 % | 69.81 % (MISS) | 12 of 17 due | `make test CFG=vision_main TEST=cam_mix SEED=3 PLUSARGS="+DV_MAP_RESET +DV_CAM_LAYOUT=0"` |
| display worst read latency, display at top QoS, five ports saturating, one refresh excepted | <= 250 core cycles | 60 (60 over all reads; DQ 86.8 %) | 0 of 17 due | `make test CFG=vision_main TEST=display_latency SEED=1` |
| same, no refresh pulled in (so that the window carries refreshes) | <= 250 core cycles | 62 (160 over all reads, 15 reads overlapping a refresh excepted; DQ 87.0 %) | 3 of 17 due | `make test CFG=vision_main TEST=display_latency SEED=1 PLUSARGS=+DV_REF_PULLIN=0` |
| DFI read-slot use, one port streaming 256 B reads | >= 90 % | 59.70 % (MISS: port bound 62.5 %; window after the first REFs forced at the postponement limit) | 8, 15 | `make test CFG=vision_main TEST=stream_rd SEED=1` (run outside the CI measurement, see known issues) |
| DFI read-slot use, two ports streaming 256 B reads | >= 90 % | 95.20 % (window after the first REFs forced at the postponement limit) | 8, 15 | `make test CFG=vision_main TEST=stream_rd SEED=1` (run outside the CI measurement) |
| same, dashcam_lite (one port / two ports) | >= 90 % | 59.48 % (MISS, port bound) / 94.44 % | 8 / 8 | `make test CFG=dashcam_lite TEST=stream_rd SEED=1` |
| isolated read to an idle bank, first beat beyond tRCD + CL (median / worst) | <= 16 core cycles | 13 / 13 | 9, 8 | `make test CFG=vision_main TEST=idle_read_latency SEED=1` |
| same, dashcam_lite | <= 16 core cycles | 13 / 13 | 8 | `make test CFG=dashcam_lite TEST=idle_read_latency SEED=1` |
| DQ utilization, camera mix (firmware address map) | >= 70 % | 79.37 % | 8, 8 | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| row-hit rate, camera mix | | 77.69 % | 8, 8 | `make test CFG=vision_main TEST=cam_mix SEED=3` |
| DQ utilization, camera mix with the reset address map (no map programming) | >= 70 % | 69.81 % (MISS; previous revision, window without the steady-state rule, not re-measured) | 12 of 17 due (both ranks) | `make test CFG=vision_main TEST=cam_mix SEED=3 PLUSARGS="+DV_MAP_RESET +DV_CAM_LAYOUT=0"` |
| display worst read latency, display at top QoS, five ports saturating, one refresh excepted | <= 250 core cycles | 44 (184 over all reads, 86 reads overlapping a refresh excepted; DQ 82.5 %; window after the first REFs forced at the postponement limit) | 8, 8 | `make test CFG=vision_main TEST=display_latency SEED=1` |
| source grouping: row-hit rate FR-FCFS / grouping, mean same-source run | | 96.97 % / 96.97 %, run 1.00 -> 2.74 (cap 4) | 12 (whole run) | `make test CFG=vision_main TEST=grouping SEED=1` |
| worst normal read under continuous writes (drain limits 16 writes, 64 cycles), reads overlapping a refresh excepted | within the bound of doc/units/txn.rst | 94 against 139 core cycles (32 without writes; 11 reads overlapping a refresh excepted) | | `make test CFG=vision_main TEST=drain_read_wait SEED=1` |
| LOW port with a read reservation of 1.05 GB/s, other ports saturating (regulator on / off) | >= reservation | 1.737 / 1.375 GB/s | 52 (whole run) | `make test CFG=vision_main TEST=min_bw SEED=1` |
| read-modify-write, insertion to the merged write's grant / rate to open rows | about 27 cycles / one per 6.75 cycles (specification's estimate) | 30 / one per 8.28 cycles (MISS) | | `make test CFG=vision_main TEST=rmw_mix SEED=1` |
| training (write leveling, read gate, read eye; 128 taps each, all lanes in parallel) | every lane within one tap of the true delay | met on every lane, 8,174 core cycles from the start to the interrupt | | `make test CFG=vision_main TEST=training SEED=1` |
| back-to-back column commands to alternate bank groups at tCCD_S | one per core cycle | not run on this revision (8000 in 8000 cycles before the registered bank requests; the unit testbench does not compile against them, known issues) | | `make utest UTEST=cmd_sched SEED=1` |
| back-to-back column commands to alternate bank groups at tCCD_S | one per core cycle | 8000 in 8000 cycles | | `make utest UTEST=cmd_sched SEED=1` |
| column commands to one bank with queued row hits (reads), refresh spans excluded | one per tCCD_L = 2 core cycles | one per 3 core cycles (MISS: 3,259 lost slots) | 3 | `make test CFG=vision_main TEST=col_rate SEED=1` |
| column commands over alternate bank groups, reads / writes, refresh spans excluded | one per core cycle (tCCD_S) | 1.00 / 1.00 (7,778 / 7,752 commands, no lost slot) | 3 / 3 | `make test CFG=vision_main TEST=col_rate SEED=1` |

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

CI time: `.ci/run` runs lint, elab and the simulator builds, then the tests, then coverage, each
part timed; on two cores of this (heavily loaded) machine it did not finish within the hour (see
the known issues).

## Known issues

Each line: what, and why. Tests that fail now are also in `dv/tests/known_fail.txt` or
`dv/unit/known_fail.txt`; they run in the regression without failing it.

- Address firewall: no test of its own in the suite yet (the firewall is open at reset, so the
  existing tests run it only in its allow-all state); its region compare has not been through
  `make synth` (one `vision_main` lane mapped alone by ABC on the ASAP7 slow-corner libraries,
  no wires: 2,547 cells, 864 ps, 19 cells deep; about 30,000 cells for the twelve lanes).
- Address firewall: a denied write granule takes a write-data slot and the SRAM write port before
  it is dropped; denied reads are answered one granule at a time through the decode-error path;
  a region change while a burst is split can divide the burst between the old and the new table;
  the APB access's `pprot` is not checked (the locks protect the table after boot).
- The unit testbench `safety_flt` does not connect the new `prog_ue_i` input of `elb_safety_flt`
  (its class parameter `PROG_CLS` defaults to none, so the bench checks the fixed classes as before).
- `make synth CFG=vision_main` misses core_clk: -910.1 ps before placement on this revision
  (-773.9 ps on the scheduler branch; second attempt at this clock, the first did not complete).
  The fixes are register stages in the column-grant to candidate to bank-machine to command-pick
  loop and in the read pick's stage 2 (each a cycle that the specifications of the transaction
  scheduler, bank machines and command scheduler must take first). The ECC decoder's path into
  the return buffers' macros now starts at the second of two decode registers; a unit synthesis
  of `elb_ecc` at vision_main (`syn/unit_synth.sh`, slow corner, no wires) gives 759 ps for stage
  1 and 794 ps for stage 2 against 2,500 ps; `make synth` has not been run on it.
- Transaction scheduler area at vision_main: 416,028 cells (411,451 on the scheduler branch), of
  which about 130,000 are the per-bank candidate bit reads (time stamp and five bits read by index
  from 96 entries for 32 banks) and about 125,000 the two picks; the index form keeps payloads out,
  but the per-bank reads and the per-entry bank selects still scale as entries x banks x
  (time-stamp width + 5). Splitting the pick into per-entry and per-bank modules made it map (each
  in seconds) at the cost of sharing.
- `make pnr` has not been run: dashcam_lite has 302,632 cells, past the 40,000 at which the layout
  goes unit by unit, and that unit-by-unit flow does not exist yet.
- One-port streaming reaches 62.50 % of the DFI read slots against 90 %: the port bound (above).
- Performance windows wait for steady-state refresh (`doc/testplan.rst`): after bring-up that
  takes about 8 tREFI of load for the pulled-in credit to be spent, and with five ports
  saturating about 16 tREFI until the first REF forced at the postponement limit, so
  `stream_rd` and `display_latency` now run two to three times as many simulated cycles. The
  steady state is judged from the device side (REFs per rank and the memory model's debt); a load
  whose debt keeps rising after the window opens fails the test on its REF count rather than
  measuring a window without refresh. In the two-core CI measurement of this revision the
  `vision_main` run of `stream_rd` (two phases, each waiting for steady state) exceeded the
  test list's time-out of 900 s on the loaded machine and was killed without output; its figures
  are from the same binary run alone without a time-out (it passed, 169,476 checks); the
  time-out is now 1800 s. With one port
  streaming, refresh of both ranks reaches the postponement limit before the window opens. `display_latency` in
  `vision_main` opened its window after the first REFs forced at the postponement limit (debt 8
  on both ranks), `cam_mix` and `idle_read_latency` after REFs at their due time.
- Camera mix with the register reset map (no map programming) reaches 69.81 % against 70 % with
  refresh on (second attempt at the figure; 68.63 % before); with the firmware map 80.36 %.
  `cam_mix` prints one map per run (the reset map by plusarg).
- Read-modify-write misses the specification's estimate (30 against about 27 core cycles per RMW
  to an open row, one per 8.28 against one per 6.75 cycles with four in flight; the two-stage ECC
  decode added one cycle to both the measurement and the estimate): `rmw_mix` fails in
  vision_main on those bounds only (every beat passes; the test still compares with the earlier
  estimate of 26 and 6.5); dashcam_lite prints 30 and one per 8.78.
- Read-modify-write: an uncorrectable read inside a read-modify-write poisons the granule and
  raises ECC_UE, but the write's B response was already OKAY (writes are posted).
- Write-back of corrected data queues four granules: a corrected read arriving while all four
  entries are in use is not written back (counted in WB_DROP_CNT); a later read or scrub pass
  corrects it. WB_DROP_CNT may lag a drop by a few cycles (the queue reports its drops one per
  cycle, never in the cycle of a drop in the write pool's insertion stage).
- A read-modify-write whose read is declared lost by the DFI read watchdog leaves its write pending
  until software re-initializes; a scrub read inside a CA parity alert window can report its
  result twice (the scrubber's counts then differ by one; not run).
- Read-modify-write reads and write-backs are counted in the per-port statistics and the
  interference monitor of the port they serve; scrub reads in those of port 0.
- With `SCRUB_AGE_LIMIT` = 0 (its reset value) a scrub read may wait indefinitely under a steady
  port read load (lowest priority, best effort). With a limit the pass bound of doc/units/ecc.rst
  holds only while high-priority port reads do not keep the read pool's reserve full, and it
  takes the read pool's worst service time as given (the transaction scheduler's specification
  states its parts, not one closed figure). No top-level test programs `SCRUB_AGE_LIMIT` yet, so
  escalation and the bound are not tested in CI; run once outside the suite (limit 16), `scrub`
  completed its passes about three times sooner, and its check of at most two scrub results after
  its stop then fails with seeds 2 and 3 (131 for 128), a tolerance that assumes no escalation. Scrub reads wake ranks from power-down and
  self-refresh.
- `elb_ecc_dec` (one beat decoded in one cycle) is instantiated only by the `ecc_rmw` unit
  testbench; the design uses its two parts, `elb_ecc_enc` and `elb_ecc_cor`, in the two decode
  stages.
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
- `txn_sched` unit testbench (rewritten for the candidate and next-candidate registers): twice
  in seed 1 the candidate shows, two cycles after a column grant, another entry than the next
  entry W2 that it showed one cycle earlier (the specification's timing rule 2 keeps W2 there
  unless the pick's order changed; the bench's model saw no change); not yet analysed whether the
  design or the bench is wrong. Every other check of the bench passes, including one column every
  2 cycles per bank with the next candidate.
- `scrub` (pass under a steady port read load with `SCRUB_AGE_LIMIT`) and `ecc_writeback` (four
  corrected reads of one burst, the full write-back queue) are written from the ECC
  specification's escalation and write-back queue; against a design without them they fail (no
  scrub read taken in 296,500 core cycles under the load; two of four corrected reads written
  back).
- `col_rate` (a) fails in `vision_main`: one bank with queued row hits takes a column command
  every 3 core cycles instead of every tCCD_L (2), because the bank machines' next-candidate inputs
  are connected to the transaction scheduler's candidate instead of its next candidate (the
  transaction scheduler's next-candidate outputs are unused in the top); `dashcam_lite` (tCCD_L of
  3 core cycles) is not affected.
- `col_rate` (b) fails in `dashcam_lite`: two slots of the window had no read queued (at least 10
  cycles, the insertion-to-DFI latency and margin) in an open bank, so 4,874 column commands
  took 9,750 cycles against one per 2; the 8-entry read pool does not keep the banks supplied
  through the deeper pick (before the pick's load stage the same traffic left no such slot). No
  slot with a queued read was lost.
- `col_rate` (c), writes: in `dashcam_lite` the two ports do not keep a write queued in every slot
  (34 slots of the window without one), so the write rate is printed as port-limited; lost slots
  with a write queued fail the test as for reads. In `vision_main` four ports keep one queued.
- Command scheduler: conservative around maintenance commands (a maintenance grant waits for the
  whole rank to be idle; bank commands wait three cycles after a maintenance command of their
  rank); the RDA/WRA-to-ACT bound may be up to two cycles longer than DDR4 needs; the training MPR
  read loads no column timer (the sequencer waits for each burst); the picks run beside the
  maintenance arbitration, so a maintenance grant leaves the column slot empty when the column
  winner is to its ranks. The isolated read takes 3 core cycles from the candidate to the ACT on
  the DFI pins (registered ACT request, pick and grant register, issue register), the
  architecture's budget line.
- The unit testbenches `cmd_sched` and `bank` were written from the earlier specifications of the
  command scheduler and the bank machines (an idle-bank ACT bypass `act_now`, requests without a
  register): they do not compile against the present interfaces and stand in
  `dv/unit/known_fail.txt` until they are rewritten from `doc/units/cmd.rst` and
  `doc/units/bank.rst`; meanwhile `make regress-build` stops at their build.
- `elb_txn_sched` is 1,004 lines, above the coding standard's 600, though most of it is
  declarations and port connections of its submodules (its own logic is the time stamp, the
  retirement decode, per-entry eligibility and the insertion muxes of internal requests).
  read loads no column timer (the sequencer waits for each burst). The isolated-read path takes
  one cycle more than the architecture's budget line for the command pick (measured total 13
  beyond tRCD + CL, target 16).
- `elb_txn_sched` is 1,064 lines, above the coding standard's 600, though most of it is
  declarations, port connections of its submodules and assertions (its own logic is the time
  stamp, the retirement decode, per-entry eligibility and the insertion muxes of internal
  requests).
- Transaction scheduler unit testbench `txn_sched` fails (listed in `dv/unit/known_fail.txt`): it
  was written from the previous specification of the candidates (shown entry moved by the column
  grant in its own cycle, full time stamp in `cand.ts`, `more_hits` read live, the pick settled
  within 3 cycles); its failures are of those kinds, and it is to be rewritten from the current
  specification (doc/units/txn.rst, "Candidates").
- Transaction scheduler: a bank whose best pick level holds one entry and whose second-best level
  holds two or more forms no third pick position, so after a column grant the next candidate
  register is empty for up to two cycles and that bank's third column command comes one cycle
  later than `tCCD_L` allows; with grouping and a cap of 1, a column grant that starts a new
  source hides every candidate not of the previous source for one load (the new source is not
  compared), one cycle without a candidate in that bank.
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
  detector cover points have no counts yet); the 90 % line and branch coverage target is not set
  up.
- Formal: the tFAW proof assumes tFAW constant after reset and at most 15 core cycles (the shipped
  configurations program 9 and 14); without that bound the induction did not finish in 10 minutes.
  The credit proofs of the return buffer and the write-slot allocator and the tFAW proof need
  invariants over the modules' internal state (pipeline contents, FIFO pointers, counter ages),
  which their harnesses assert in every cycle.
- Planted faults: `make mutants` fails on this revision. Of the 30 rows (seed 20261219, drawn on
  this tree) 16 were killed and 2 are waived as equivalent by inspection (m21, m25; eqy not run)
  in the last full run; 2 are error rows (m23, m28: a continuation line and a parameter value
  need a dashcam_lite build of their own; those builds were stopped for time). Checks were added
  since for five of the ten survivors and pass on the design in `dashcam_lite`: the interference
  interrupt with its enable off (m08, `interference`), qactive in self-refresh with no request
  and with a read held at a quiesced port (m09, m11, `quiesce`), RAM parity injections on eight
  granules each (m17, `fault_inject_data`; that seed 1 stores parity bit 0 = 1 in an injected
  word is not shown) and the self-test's encoder patterns (m19, `bist_fail`, an RTL probe of the
  testbench that fails at gate level). The runner has not been run on these rows, so their kills
  are not confirmed, and the changed tests were not run in `vision_main`. Still without a test:
  m10 (the replay flag's reset value shows only in the first cycle after reset), m12 (a replay
  wait 12 cycles short), m16 (the specification does not define the self-test's bit
  positions), m29 (the specification does not define the training status of lanes beyond the
  configuration) and m30 (equivalent by inspection, eqy not run, and not waivable as two
  waivers are used: the default word is only taken at invalid window positions). The whole run
  took 79 minutes on this machine (two jobs, load about 25 from other builds), 28 minutes of it
  the one dashcam_lite build.
- Planted faults: the runner builds each test binary once with every fault behind a run-time
  select (`+ELB_MUT`), not one build per fault; the candidate top-level tests are `dashcam_lite`
  only, so a fault on a line that only `vision_main` elaborates (a second rank) is not caught by
  the candidates.
- Address firewall verification: no legal AXI burst is decided by more than one region (region
  bounds are on 4 KB boundaries, which no legal burst crosses), so the firewall coverage's bins of
  a burst over several regions and of a burst in part denied stay empty; the tests change the
  region table only with the ports idle, so a burst checked partly against an old and partly
  against a new table is not tested. In the random rounds of `firewall` the first and last log
  records are checked against the denials that may have come first or last by their handshake
  times (the order of violations within one core cycle is not observed).
- CI time on two cores: not within the aim of 30 minutes or the bound of 60 on this machine
  today. Measured with `taskset -c 0,1` on a fresh clone of this revision's first commit, empty
  HOME, while the machine ran at a load average of 20 to 23 on its 8 cores: the part "lint, elab
  and builds" took 5,300 s (88 minutes; 78.7 CPU minutes; the vision_main simulator's C++ compile
  alone 3,511 s, its verilation 531 s, its Verilator lint 446 s); the test part had finished 48 of
  the 80 top-level runs after 46 minutes when the measurement was stopped at the end of the
  session (one of them, the vision_main `stream_rd`, killed by the 900 s time-out; every other
  finished run passed), and the coverage part had not run. The builds now carry line and user coverage (28.5 MB of generated C++ against 22.0
  MB for dashcam_lite). The previous revision's 29.0 minutes (18.6 of them builds) were measured
  on a less loaded machine, so the minutes do not compare; the saving still to find is in the
  build (a lower C++ optimization level, vision_main linted once instead of built and linted).
- Coverage below target: `make coverage` fails. Partial report of this revision (the 36 CI runs
  of both configurations that had finished, and 9 dashcam_lite runs of the same design and
  coverage code: smoke, stream_rd, idle_read_latency, cam_mix, alert_b2b, refresh_rmw, rmw_ue,
  sr_r_backpressure, raw_cross_port; no unit testbench data): 95.79 % of lines (5,320 / 5,554),
  88.63 % of branches (1,941 / 2,190), 398 lines and branches of assertion code excluded. Units
  below 90 %: ecc (89.3 % branches), init (85.5 % branches), power (85.3 % lines, 75.4 %
  branches), refresh (78.4 % / 68.0 %), regs (80.7 % branches), safety (86.1 % branches); the
  power, refresh and safety tests of the list (power_down, quiesce, sr_r_backpressure, refresh,
  dfi_update, fault_inject, fault_detect) had not all run, so the full list must run before
  tests are assigned (the uncovered lines and branches per file are in
  `build/<user>/cov/uncovered.txt`). Cover points: 391 of 579 bins hit, all five race bins
  (raw_xport_buf in the vision_main runs, the other four in the dashcam_lite runs); 74 misses
  are listed in `dv/cov/known_miss.txt` (illegal or impossible by the DDR4 and AXI4 rules, or
  never produced by the controller); 114 other misses are neither hit nor listed yet. Line
  coverage in Verilator counts each if/else arm, case item and conditional-operator arm as a
  point; "branches" are those points (`doc/testplan.rst`). Build cost of coverage, dashcam_lite:
  28.5 MB of generated C++ against 22.0 MB, 14.1 against 11.6 CPU minutes to build (+21 %), and
  `stream_rd` 19.1 against 16.4 CPU seconds to run (+16 %).
