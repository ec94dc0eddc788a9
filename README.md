# Maybole-ATCM

Maybole-ATCM is an automatic tube-current modulation controller for CT. It
reads a preview of every projection from the DAS, predicts the attenuation of
the view d views ahead, and commands the X-ray generator's tube current for
that view over a byte-wide link. Every command is held within the current,
power, anode-heat and one-rotation dose limits of the active kV, and a
diverse checker recomputes those limits before a frame leaves the block.

The block is hand-written Verilog-2005 (top module `mbt_top`, one 333 MHz
clock) with a SystemVerilog testbench and a Python reference model.

This is release 1.0 with ECG-gated cardiac modulation added. `FEATURE`
bits 31:16 read 0x0100 (major 1, minor 0), and `sw/mbt_regs.h` gives
`MBT_RELEASE_MAJOR` and `MBT_RELEASE_MINOR`. ECG gating runs end to end and
is tested at the top level, but its closure (release 1.1) is not complete
(see the known issues), and the release field stays at 1.0 until it is.
With the ECG enable off, which is its state after reset, the block behaves
as release 1.0. The measured results and known issues follow, each figure
with the make target that measured it.

## Block diagram

```
 DAS preview ─► ing ─► log ─► red ───────────► join ─► fit ─► mod ─► lim ─► chk ─► glk ─► command bytes
                 │                              ▲       │      ▲      ▲ │     ▲      ▲
                 └─ record ─► ang ─► zrf ───────┘       │      │      └─┴─────┘      │
                               │                        ▼ pop  │ weight              │
                               └─────────────────────► ecg ────┘                     │
 ecg_trigger ───────────────────────────────────────────┘                            │
 readback / ack ─────────────────────────────────────────────────────────────────────┘
 APB4 ◄──► reg ─► configuration, gain and z tables, events, statistics, irq      safe_state ◄── chk
```

| Unit | Function |
|---|---|
| ing | view framing, CRC-32 at 32 bits per cycle, gain and offset correction, bad-channel replacement |
| log | ln(I0/I) in Q4.12 from an interpolated table, cubic water beam-hardening correction |
| red | per-row-group sums, largest 9-channel boxcar mean, axial or helical metric |
| ang | angle unwrap, rotation boundary, mean increment, predicted angle, sin 2θ and cos 2θ |
| zrf | couch prediction and interpolated scout z profile |
| fit | sliding harmonic fit over half a rotation with exact running sums, solve on four shared multipliers, opposite view corrected by its odd part, blend |
| mod | exponential modulation law, z factor, organ-dose window, ECG weight |
| lim | slew, min, max, power, anode heat and one-rotation budget in a fixed priority, bound code of the deciding limit |
| chk | diverse recomputation of every cap with its own heat arithmetic, watchdogs, safe-state machine |
| glk | frame build with CRC-32, ack deadline with one resend, readback monitor |
| reg | APB4 map, validation and commit at a rotation boundary, event FIFO, per-rotation statistics, interrupt |
| ecg | R-wave trigger, R-R interval history and mean, arrhythmia and loss detection, cardiac phase of the target view, ECG weight |

## Repository

| Path | Content |
|---|---|
| `rtl/` | RTL, one folder per unit, `rtl/mbt_default.f` lists the design |
| `rtl/include/` | localparam include files, `mbt_defs.vh` holds the shared formats |
| `sw/mbt_regs.h` | register map for software |
| `doc/interface.rst` | specification of ports, formats, registers and every unit |
| `doc/microarchitecture.rst` | unit partition and internal interfaces |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/testplan.rst` | requirements and rules mapped to tests, cover points |
| `doc/implementation.rst` | synthesis, timing and layout on ASAP7 |
| `doc/prediction.rst` | prediction on small detectors, measured in the model |
| `dv/model/` | transaction-level reference model (Python, NumPy, zlib) |
| `dv/top/`, `dv/unit/` | top-level and unit testbenches |
| `dv/checkers/` | bound SystemVerilog assertion checkers |
| `dv/mutants/` | mutant table and runner |
| `formal/` | SymbiYosys harnesses |
| `model/` | Murphi model of the link's ack and resend rules |
| `syn/` | OpenROAD flow configuration for ASAP7 and the elaboration check |

## Features

- Preview stream of up to 1,024 channels by 8 row groups at one 32-bit beat
  per cycle, TREADY held high outside reset, CRC-32 checked at 32 bits per
  cycle, runts dropped, framing and CRC errors flagged.
- Gain, offset and bad-channel correction from an 8,192-entry table, line
  integrals in Q4.12 with cubic water beam-hardening correction.
- Prediction d views ahead (1 to 256) from a sliding 2θ harmonic fit over half
  a rotation with exact running sums, blended with the opposite view, and a
  scout z reference for helical scans. The opposite view is corrected by the
  odd part of the metric, extrapolated from four ring entries, so that
  off-centre patients are followed (weight `OPP_WEIGHT`, 0 gives the plain
  opposite view).
- Modulation by mA_ref · zref · exp(γ(p_pred − p_ref)) · w(θ) · e with an
  angular organ-dose window and the ECG weight e.
- ECG-gated modulation: an asynchronous R-wave trigger behind a
  synchronizer, a refractory time, the mean of the last 1, 2, 4 or 8 normal
  R-R intervals with its reciprocal and thresholds formed in the
  background, arrhythmia and loss detection (a premature beat with its
  pause, an interpolated beat, a glitch and one missed beat keep the mean),
  the cardiac phase of the target view, and a weight of 1.0 in a phase
  window that may wrap through the R wave, with linear ramps down to a
  floor outside it. Frames of reduced views carry `ECG_REDUCED`.
- Slew, min, max, power, anode-heat and one-rotation budget limits in the
  limiter, each recomputed by a diverse checker with its own history and its
  own heat arithmetic.
- Safe state within 8 cycles of any cause, with only the fallback current
  sent until software clears it. Every record in flight when safe state
  rises leaves at or below the fallback, also after a quick clear, and
  events are logged in the order in which they take effect.
- A commit that lowers the heat limit is refused, also while it waits for
  the rotation boundary, as soon as the present heat plus the heat of three
  views at max could exceed the new limit.
- 16-byte command frames with CRC-32, ack deadline with one resend, readback
  monitor with a loop latency of up to 511 frames.
- APB4 registers with shadow sets committed at a rotation boundary, commit
  validation, a 32-entry event FIFO and an interrupt. No event of the
  checker is dropped before the FIFO, whatever the rate of causes and
  clears, because a full checker queue moves a second event into the FIFO
  in every cycle.
- Per-rotation statistics: views, CRC and framing errors, runts, new frames,
  resends, late and unknown acks, readback mismatches, safe entries,
  prediction sources, cap cuts and the limit that bound each view, minimum,
  maximum and sum of the final setpoints, peak heat of limiter and checker,
  and the metric. A snapshot is copied in one cycle at each rotation close,
  partial rotations at the end of a scan are closed too, and software reads
  a consistent snapshot by the rotation count read before and after.
- Six build parameters (organ window, z reference, opposite view, beam
  hardening, readback monitor, ECG gating). The minimum build has all six
  at 0.

## Running the checks

CI runs `.ci/run`, which installs the distribution packages that are missing,
fails at once when less than 6 GB of disk is left for `build/` (a full run
leaves about 5 GB there), and then runs the test command

```
make ci
```

which is, in order, `make lint`, `make test`, `make elab`, `make formal`,
`make mutants` and `make coverage`.

| Target | What it does |
|---|---|
| `make lint` | the Verible format check, then Verilator `-Wall` and slang on the default and the minimum build |
| `make format`, `make format-check` | Verible formatting with the flags in `rtl/verible_format.flags`, and a check that lists every design file and include that differs from its formatted form |
| `make test` | every unit and top-level test in both builds, closing with `N passed, N failed`; the simulators are built with coverage, and each test writes its coverage data |
| `make elab` | Yosys reads the design, fails on a latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the link, safe-state entry, the event queues and the ECG enable check of the register unit, unit latencies, fit window sums, the caps, budget and heat invariants of limiter and checker, and the weight, weight queue, states, sets and refractory time of the ECG unit |
| `make mutants` | the mutant rows of the units in `dv/mutants/ci_units.txt`; an eqy proof is reused while the hashes of every file it reads are unchanged |
| `make coverage` | line, branch and cover-point coverage of the `make test` run, with no second simulation |
| `make model` | the Murphi model of the link (needs the `rumur` package), outside CI |
| `make synth`, `make synth-unit UNIT=<u>` | ASAP7 synthesis and slow-corner timing, with cells per submodule for a unit, outside CI |
| `make pnr`, `make pnr-<u>` | layout unit by unit from `syn/config.mk` and `syn/constraints.sdc`, with the top-level logic and the reset distribution, outside CI, see `doc/implementation.rst` |
| `make sta-top` | timing of the assembled block over the routed units of `make pnr` in OpenSTA at both corners, outside CI |
| `make test-full` | the full-size top-level runs (1,024 × 8 channels at 600 and 4,800 views per rotation, 1.5 rotations, and the prediction figure at 1,024 channels), outside CI, closing with `N passed, N failed` |
| `make gl-reset`, `make gl-top` | the synthesized netlist of `mbt_top` from X through reset (Icarus), and one top-level case on it (Verilator, `short` unless `GL_TOP_CASE` names another), outside CI; `BUILD_VARIANT=minimum` runs `make synth` and both checks on the minimum build |

A test passes when it exits 0 and prints a line starting with PASS. Tests
listed in `dv/known_issues.txt` are reported separately and do not fail the
run. Setting `COVERAGE=0` builds the simulators without coverage.

`.ci/run` was measured on two cores (`taskset -c 0,1`, so `make` runs two
jobs) from a clean clone with an empty HOME and no layout or other build
beside it: the whole run passed in 84.8 minutes, of which `make lint` and
`make test` (282 tests and 2 known issues) took 30, `make elab` and `make
formal` (180 runs) 48, and `make mutants` (53 rows, eqy records reused)
and `make coverage` 7. That is inside the 120 minutes of CI and above the
half hour the requirements aim at. An earlier run with ECG gating took
18.2 minutes on eight cores. The unit simulators are compiled without
optimization and the top-level simulators at -O1, because compiling takes
most of the time of `make test`.

## Measured results

Each figure names the make target and test that measured it. Timing figures
are cycle counts, taken from simulation or proved.

| Figure | Requirement | Measured | Measured by |
|---|---|---|---|
| Latency, last sample beat to first frame byte, command ready high | at most 192 cycles | 112 cycles over 421,262 views of every top-level test, the largest in `top_safe_offsets_ready_low_default`, a case that holds command ready low; 89 cycles in the gated scans of `top_ecg_rhythm_40` to `_180` | `make test`, `top_latency` |
| Latency, proved on `mbt_top` with every unit replaced by its proved latency contract | at most 192 cycles | 104 cycles (101 in the minimum build, also with ECG gating added to it), reached by the cover tasks; the ECG weight is queued at least 36 cycles (20) before fit's record takes it | `make formal`, `lat:top_latency:bound`, `lat:top_latency:bound_min`, `lat:top_latency:bound_min_ecg` |
| Latency at full size, 1,024 × 8 channels, 600 and 4,800 views per rotation, 1.5 rotations | at most 192 cycles | 89 cycles (85 in the minimum build) | `make test-full` |
| Preview TREADY outside reset | never low | never low at one beat per cycle, 1,024 × 8 and 16 × 1 | `make test`, `ing_full`, `ing_small`, every top-level test |
| Log accuracy | within 2^-10 of float64 | worst 0.13 of 2^-10 on the table-segment grid | `make test`, `log_accuracy` |
| exp accuracy | within 2^-11 relative | worst 2.4e-5 relative (2^-15.3) on the segment grid | `make test`, `mod_exp2` |
| Fit against numpy.linalg.lstsq | within the specified bound | worst 0.15 of the bound, W from 8 to 2,400 | `make test`, `fit_lstsq` |
| Prediction, ellipses of ratio 1.0, 1.5, 2.0 and 2.5, each centred and at (34, −20) and (−28, 28) mm, 1,200 views, lookahead 8, 64 channels, default build | 95 % within 0.05 on each | 99.2 % to 100 % on each, 99.8 % in all (14,270 of 14,304 views) | `make test`, `top_prediction_default` |
| Prediction, same twelve phantoms on a 1,024-channel detector, default build | 95 % within 0.05 on each | 99.3 % to 100 % on each, 99.8 % in all (14,274 of 14,304 views) | `make test-full`, `full_prediction_1024` |
| Full-size scans, 1,024 × 8 channels, axial and helical at 600 and 4,800 views per rotation and the minimum build at 4,800, 1.5 rotations each | every frame equal to the model's | 900 to 7,200 frames a scan, all equal, with the fit window full, the opposite view and its correction in use (default build) and the budget ring wrapped | `make test-full` |
| Prediction, same phantoms at 16 channels (semi-major axis 170 mm, I0 2^22), default build; circles of 150 mm at I0 2^20 in the model | 95 % within 0.05 on each | centred and at ratio 1.0, 1,184 of 1,192 views (99.3 %) to 100 %; off centre at ratio 1.5 to 2.5, 878 to 1,069 of 1,192 (73.7 % to 89.7 %, known issue); the 150 mm circle at (−28, 28) mm 1,163 of 1,192 (97.6 %); with the channels evenly in fan angle and I0 itself in every header, that circle 1,130 to 1,147 of 1,192 (94.8 % to 96.2 %), below 95 % on 8 of 40 noise seeds (known issue), at (34, −20) mm 1,138 to 1,148 and centred 1,190 to 1,192 on 10 seeds each | `make test`, `top_prediction16_default`; `make prediction-study`, parts `reach` and `angle` |
| Prediction, 64-channel phantoms, minimum build | reported | 36.1 % (5,167 of 14,304) | `make test`, `top_prediction_minimum` |
| Prediction at lookaheads 8 to 256, four ellipses, `OPP_WEIGHT` 1.0 and 0 | 95 % within 0.05 at lookahead 8, others reported | 99.5 % at 8 with weight 1.0; 57.2 % to 65.1 % from 64 views (table in `doc/testplan.rst` 2.1) | `make test`, `top_prediction_long_default` |
| Commit heat margin, attach to heat update | within 83 cycles, three views (specification, registers 11.5.1) | 80 cycles, 77 in the minimum build, proved on `mbt_top` | `make formal`, `lat:top_latency:bound`, `lat:top_latency:bound_min` |
| ECG gating, views inside the window by more than 2^-12 of the true phase that leave modulation at full weight, regular rhythm, once GATING is reached | 100 % at 40 to 180 beats per minute, 600 to 4,800 views per rotation, lookaheads 1 to 256 | 100 % in every case: 6,416, 2,054, 3,146 and 1,068 views at 40, 75, 120 and 180 beats per minute at the top level, none held below full by the slew; 16,778, 9,096, 5,786 and 3,837 records in the unit tests | `make test`, `top_ecg_rhythm_40` to `top_ecg_rhythm_180`, `ecg_rate40` to `ecg_rate180` |
| ECG phase against float64 E/mean mod 1, on the circle | within 2^-12 | at most 0.062 of 2^-12 (one Q0.16 step) in every record of every unit test | `make test`, `ecg_phase` and every `ecg_*` test |
| ECG reaction bound after an early R wave, a late crossing or a loss | e = 1.0 from the record sampled in the cycle after the decision (0 cycles, specification 10.11.8) | met for 17 such causes, every record sampled in the cycle after at 1.0 | `make test`, `ecg_reaction` |
| ECG return after a premature beat with its pause, an interpolated beat, a glitch and one missed R wave | GATING within two beats, mean unchanged | 2.00, 1.00, 1.00 and 2.00 beats, mean unchanged | `make test`, `ecg_dr20`, `top_ecg_dr20` |
| ECG unit area and setup slack before placement | no negative slack | 20,786 cells, +444.1 ps under the port budgets | `make synth-unit UNIT=mbt_ecg` |
| Line and branch coverage | 90 % | 99.6 % of lines (6,107 of 6,129), 98.7 % of branches (3,315 of 3,360), the ECG unit 99.0 % and 97.3 %, every cover point of the test plan hit | `make coverage` |
| Fit area | arithmetic shared where the record interval allows | 50,381 cells with the correction (99,740 before the solve shared its multipliers, on earlier RTL) | `make synth-unit UNIT=mbt_fit` |
| Checker, limiter, modulation and register area | arithmetic shared where the record interval allows | 30,231, 29,060, 19,168 and 42,990 cells (42,176, 34,871, 24,206 and 40,498 before the sharing, on earlier RTL) | `make synth-unit` |
| Setup slack before placement, 333 MHz, slow corner, port budgets of `doc/implementation.rst` section 3 | no negative slack | +292.6 ps for the full design (240,527 cells, 17 macros), every unit and both targets of the top-level logic alone positive (+152.2 ps to +718.4 ps) | `make synth`, `make synth-unit` |
| Synthesized netlist from X through reset | every control output known | known in every cycle, safe state held in reset, on the default and the minimum netlist; on the routed `mbt_red`, its valid known in every cycle | `make gl-reset`, with and without `BUILD_VARIANT=minimum`; `make gl-red` |
| Synthesized netlist, one top-level test | passes | on the default netlist `short` (48 frames), `ecg_commit` (3,000 frames, 1,997 of them reduced) and `axial` (1,800 frames); on the minimum netlist `short`, `ecg_inert` (4,000 frames with trigger pulses during the scan) and `axial`; every frame equal to the model's | `make gl-top GL_TOP_CASE=<case>`, with and without `BUILD_VARIANT=minimum` |
| Minimum build, setup slack before placement, slow corner | no negative slack | +190.3 ps (182,544 cells, 14 macros) | `make synth BUILD_VARIANT=minimum` |
| Layout under port budgets that add up across every unit boundary, every net routed, no DRC, no negative setup, hold, recovery or removal slack at WC and BC | every unit and the top-level logic | all 14 targets pass at both corners on the present RTL (hold at BC +2.9 ps to +16.6 ps, setup at WC +64.8 ps to +670.2 ps, no slew, capacitance or fanout violation); the reset net, laid out over a die of the 14 dies' area with its ends at the boundary, reaches the farthest end at 513.1 ps, inside the 540 ps budget | `make pnr-<u>`, `make pnr-mbt_rst_dist` |

The top-level tests compare every frame byte for byte with the reference
model in both builds, and the statistics tests compare every field of every
rotation snapshot with the model. The prediction tests list their misses by
view and error in the test log.

## Known issues

- Prediction on a 16-channel detector (`top_prediction16_default`, listed in
  `dv/known_issues.txt`): off-centre ellipses of ratio 1.5 to 2.5 reach
  73.7 % to 89.7 % within 0.05. With the channels spaced evenly in fan angle and
  I0 itself in every header (`make prediction-study`, part `angle`), the
  circle of 150 mm at (−28, 28) mm and I0 2^20 misses as well. It reaches
  1,130 to 1,147 of 1,192 views over 40 noise seeds, below 95 % on 8 of
  them. At (34, −20) mm the same circle reaches 1,138 to 1,148 over 10
  seeds. With the channels evenly in ray distance and the header I0 drawn,
  as the tests make them, the circle at (−28, 28) mm reaches 1,163 (part
  `reach`). The 9-channel boxcar spans more than half the field at 16
  channels and its maximum jumps as the ellipse edges cross channels. Two
  forms of the odd-part correction were measured in the model (first order
  reached 88.3 % to 93.6 % at ratio 2.0 and 2.5 on 64 channels), and the
  second-order form was built, which meets the figure on every phantom at 64
  channels. A study in the model (`make prediction-study`,
  `doc/prediction.rst`) found no form within the architecture that reaches
  95 % at 16 channels: the best, a damped extrapolation, reaches 88.2 %
  there and falls to 41.0 % at 64 channels. At 32 channels the design meets
  95 % on those twelve phantoms (semi-major axis 170 mm, I0 2^22), but not
  on every ellipse of the requirement (next item).
- Prediction on a 32-channel detector (`top_prediction32_default`, listed
  in `dv/known_issues.txt`): off-centre ellipses of ratio 2.5 miss 95 %
  within 0.05. At I0 2^20 the ellipses of 150 × 60 and 60 × 150 mm at
  (34, −20) and (−28, 28) mm reach 86.7 % to 93.3 % (1,034 to 1,112 of
  1,192 views), and the 68 × 170 mm ellipse at (34, −20) mm reaches 93.5 %.
  That ellipse also misses at I0 2^22 with 93.6 % (`make
  prediction-study`, part `reach`). The other 170 mm ellipses of the test,
  170 × 68 mm at both centres and 68 × 170 mm at (−28, 28) mm, reach 95.3 %
  to 98.7 % at 2^20 and 95.6 % to 99.1 % at 2^22. The misses come from the
  kinks of the boxcar maximum, as at 16 channels (`doc/prediction.rst`
  section 6). At 64 channels, ellipses of 150 mm at ratio 1.0 to 2.5 and
  I0 2^20 reach 98.5 % to 100 % in the model. The tests space the
  channels evenly in ray distance. With the channels evenly in fan angle
  and I0 itself in every header (`make prediction-study`, part `angle`,
  five noise seeds per ellipse), 170 × 68 mm ellipses miss as well. At
  (−28, 28) mm they reach 94.1 % to 95.2 % at 2^20 and 94.9 % to 95.1 % at
  2^22, at (40, 0) mm 90.9 % to 91.9 % at both doses, and at (34, −20) mm
  94.6 % to 95.6 % at 2^20. With that spacing the 150 mm ellipses of ratio
  1.0 to 2.5 at 64 channels reach 98.5 % to 100 % (three seeds each). On
  the ellipse at (40, 0) mm, `OPP_WEIGHT` and `BLEND` from 0 to 0.75 reach
  at most 82.4 %. The nearest of the other forms measured there, a linear
  extrapolation 2 p(k) − p(k − d) that the design does not offer, reaches
  94.7 % to 95.4 % and misses on some seeds. The figure is therefore met
  from 64 channels only.
- The correction assumes a short lookahead. At 1,200 views per rotation
  (`top_prediction_long_default`, four of the twelve ellipses) the full
  weight reaches 99.5 % within 0.05 at a lookahead of 8, 65.1 % at 64
  against 64.7 % with the weight at 0, and 57.2 % at 128 against 64.7 %.
  The specification gives these lookaheads and tells software to set
  `OPP_WEIGHT` to 0 at long lookaheads.
  At 64 views and more, neither weight brings the off-centre ellipses of
  ratio 1.5 and 2.5 near 95 %, which the requirements ask at a lookahead of
  8 only.
- The model build of `lat:top_latency:bound_min`, about 80 s on its own,
  once outran the proof limit of 1,800 s in a CI run and failed it, for a
  cause not found. 24 builds of the same model, eight at a time, all
  finished in 83 to 104 s. Each proof's Yosys runs on one thread
  (`YOSYS_MAX_THREADS=1`), and a proof that fails prints the end of its
  model build log.
- Heat proofs: the heat invariants of limiter and checker are proved by
  k-induction at two sets of fixed heat coefficients, K = kV · k_heat = 320
  (kV 80, k_heat 4, s = 8) and K = 300 (kV 100, k_heat 3, s = 4), with
  k_cool 2^-6. The K = 300 runs assume the rounding and the order of the
  heat products on the values of one cycle; those two lemmas are proved
  apart (`lim:heat_round:*`, `doc/testplan.rst` 4.12) for every K below
  2^24 and every shift. The heat bound with free coefficients
  (`lim:lim_bound:free`) is not proved. Heat runs with kV, k_heat and s
  free (`lim:lim_heat_free:*`, `chk:chk_heat_free:*`) prove the event
  counters and the heat state, but the product pipelines were not decided
  in 600 to 900 seconds, so the heat invariants hold for those two
  coefficient sets only.
- The cap, budget and heat proofs are assume-guarantee between limiter and
  checker and run with one reset, enable held high, no commit, no cooling
  while disabled and no drain, and records at least 16 cycles apart. The
  cooling hold of a drain record is covered by simulation only. The link
  proof runs with the readback monitor left out, which is proved on its
  own. No proof shows that a frame is eventually sent while the command
  link holds ready low. The readback cause meets the 8-cycle bound exactly,
  with no margin.
- Commit heat check: the margin of three views needs every record to reach
  the heat registers within 83 cycles of the angle's attach. `make formal`
  proves 80 cycles (77 in the minimum build) on `mbt_top` with its own
  wiring, joins and FIFOs, every unit replaced by a model of its proved
  latency contract (`lat:top_latency:*`, `doc/testplan.rst` 3.2). The
  contracts rest on unit proofs run with rings of 16 entries, NCH and NRG
  held while a packet is in progress, and the heat load and k_cool held
  while a record is in limiter or checker; these register unit conditions
  are assumed, not proved, and decay(H) <= H is not proved there. The
  register unit's own part of the check is covered by simulation
  (`reg_commit_heat`, `reg_commit_margin`, `top_commit_heat*`) and the
  bound assertion `a_heat_records`. Cooling is left out of the margin, so a
  commit that lowers the limit needs 3 · heat(max) of headroom below it.
  The link proof runs with the readback monitor left out.
- Cooling while disabled is conservative when `HEAT_KCOOL` is written
  every five cycles or more often, which holds the steps back. A heat load
  while disabled takes the place of a cooling step due in the same cycle;
  the register unit loads the heat only with an enable, so no test reaches
  it. The cooling timer is checked in simulation and by the bound assertion
  `a_cooling_step_due`; no proof covers it (the cap and heat proofs hold
  `VIEW_PERIOD` and keep the block enabled).
- Statistics: link facts that occur after the partial close of a scan's
  last rotation (a resend or a safe entry of its last frames) are cleared by
  the next enable and appear in no snapshot, only in the event FIFO. The
  statistics tests place per-cycle facts from a trace of the ports and
  assume an idle link and fixed unit latencies. The cycle of a readback
  mismatch is checked within its specified window of three cycles.
- Mutants: M01 and M09 are waived survivors, both equivalent by reasoning.
  The ECG gating unit has rows M51 to M56, and each is killed by the unit
  test it names.
  M09 (reset value of the angle's lookahead step) could not be proved by
  eqy, whose partitions holding the record registers contain both copies of
  the sine tables. M21, M38, M42, M44 and M47 are reset values that the
  connected units never read; they are killed by the reset-state assertion
  `a_reset_clears` (`dv/checkers/mbt_reset_sva.sv`), which checks the
  reset state the specification gives. The mutant script draws wire
  declarations with an initializer only with `--wires`. M45 to M50 were
  drawn that way from the safe-state rules of limiter and checker. M49
  (limiter fallback loaded after its commit) is killed only by
  `chk_safe_fallback_commit`, which writes the shadow fallback after a
  commit. The checker's event queue logic, held mostly in wire
  declarations, still has M41 as its only row. The eqy record of M39 is
  void after any edit of the files it reads, and the record must be
  renewed (`dv/mutants/run.py --ids M39 --record`) with every change of
  the checker. Its proof runs long because the RAM wrapper is flattened
  into thousands of partitions, so the renewal is given `--timeout 3000`.
  It was last renewed after the checker's pad widths were named, when
  the proof took 18 minutes for 1,722 partitions (earlier renewals took
  more than half an hour, past the limit of `make mutants`). Every
  checker row was then run again (`run.py --units chk`): 12 killed and
  M39 equivalent by its renewed record.
- Layout: the assembled block is signed off in two ways. The unit layouts
  carry port budgets that add up across every boundary
  (`doc/implementation.rst` section 3), and `make sta-top` times the
  block once over the routed netlists and parasitics of all 14 units
  (section 5.5). Both pass, but `make pnr` was not run as a whole, only
  each of its targets with `make pnr-<u>`. The reset net is laid out as a
  bound over a die of the 14 unit dies' area (section 5.4), because the
  block has no floorplan, and meets its budget at the farthest end by
  26.9 ps, a margin seen only after extraction of the routed net (the
  estimate of global routing was -129 ps). The wires between unit ports
  at the top level are in no layout: their only allowance is 60 ps
  between the sender's 840 ps and the receiver's 900 ps, and `make
  sta-top` takes them as ideal. The chip-level clock distribution is in
  no layout either: it must give each unit the clock delay that aligns
  its registers with those of the other units, and `make sta-top` models
  it as a delay per unit of up to 259.5 ps. With one clock edge at every
  unit, hold and removal at BC fail by 48.8 ps and 73.0 ps. A layout
  needs up to 20.3 GB (`mbt_fit`), so only one unit with four macros or
  `mbt_fit` can be routed at a time on the 24 GB machine, and the full
  design, which would need about 100 GB, is not laid out in one piece.
- Gate level: `make gl-top` simulates two-state functions without delays,
  and the bound checkers are not compiled for the netlist. Only `make
  gl-reset` looks for unknown values. On the present default netlist
  `short`, `ecg_commit` and `axial` were run, and on the present minimum
  netlist `short`, `ecg_inert` and `axial`; the other cases of
  `dv/model/cases.py` were run only on earlier netlists. `make synth`
  checks that the six optional blocks are present in the default netlist
  and absent from the minimum one by their instance names only.
- ECG gating is not closed. Every unit, `mbt_ecg` and `mbt_reg` with its
  ECG registers included, passes its layout under the present port
  budgets, but the two parts of the layout item above are in no layout,
  the phase product and the interval sum are checked in simulation only,
  and the release field stays at 1.0.
- ECG tests run on a scaled time base. A heartbeat at 75 beats per minute
  is 2.7e8 cycles at 333 MHz, so the top-level cases take 24 cycles per view
  and a rotation time of 0.28 s (17,136 to 617,136 cycles per beat), and the
  unit tests 48,000 cycles per second of rhythm. The unit counts cycles
  only, so the ratios of views, beats and phases are those of a real scan,
  but timers, the refractory time and the loss timeout never reach the
  values of a real scan in simulation. Timer and event-data saturation,
  the wrap of `ECG_R_COUNT` and the 35-bit interval sum at the largest loss
  timeout are checked in the model self-test only.
- ECG set switch: the specification bounds the switch of a new set at 40
  cycles after the history changes, and the unit switches after 35. The
  unit tests check the exact cycle. The top-level check accepts either the
  old or the new set for a record sampled inside that span, so a record
  there is checked less strictly.
- ECG test gaps: at the top level the reaction bound is checked to the
  cycle for an early R wave and a loss, and a late crossing only through
  frame equality; no case takes the reference time of a view cut by the
  watchdog; 40 beats per minute runs only at 4,800 views per rotation for
  1.3 beats and a lookahead of 1 only at 75 beats per minute; ECG events are
  compared among themselves, not in their order against other sources; in
  `top_ecg_safe` only the flag and the fallback are checked after the
  watchdog trip, with no clear afterwards. The trigger is driven in step
  with the clock, so the edge detected one cycle later (an edge between
  two clock edges) is not exercised. The weight queue is popped 25 to 60
  and 120 to 126 cycles after its record.
- ECG area: the phase and weight pipeline holds six multipliers of up to
  17 × 16 bits (13,400 of the unit's 21,700 cells by module) although
  records are at least 16 cycles apart. Sharing them would need a longer
  unit latency and was not done.
- A commit record and `mbt_reg_cfg_load` in the same cycle at the ECG unit
  are not modelled; the register unit raises the load only at an enable,
  when no record is in flight, and no test drives both.
- The limiter and checker unit model (`limchk_model_pkg`) was written by
  the designers of the watchdog and cooling-hold rules. A second cycle
  reference of those rules (`limchk_rules_pkg`), written from the
  specification alone, now runs beside it in every `tb_limchk` test, and
  found a clear in the cycle of a view timeout lowering safe state and a
  `VIEW_PERIOD` written while disabled at or below the running count, or
  0, stopping the cooling steps for up to 2^24 cycles. Both were design
  faults against the specification and are fixed. The second reference
  models the watchdog cause only and takes the value of each final setpoint
  from the design; no test checks the order of the SAFE_CLEAR and
  SAFE_ENTRY events of a clear in the timeout cycle, which the
  specification now gives.
- Safe state: the rules of section 10.9 (a record that saw safe state from
  its loop stage on leaves as a safe record, the reference lowered in the
  cycle it is read, one fallback for limiter, checker and link, events in
  take-effect order) are checked by the independent reference
  (`limchk_safe_pkg`, tests `chk_safe_*`), the top-level tests
  `top_safe_*`, the command-link checker `mbt_cmd_slew_sva` in every
  top-level test, and the proofs `safe:safe_setpoint:setpoint`,
  `safe:safe_entry:events` and `glk:glk_frames:lowered`. The setpoint
  proof runs with one reset, static fields held, loads and history clears
  only with no record in flight, and heat and budget cut to free values.
  Across records dropped on queue overflow the command-link checker
  allows one up slew per record, dropped ones included, because each
  dropped record still moved the slew reference. The generator can then
  see two consecutive frames more than one up slew apart, which the
  specification allows and the checker accepts. No top-level test starts a
  resend in safe state.
- Event floods: ingest and link raise four events in 21 cycles only under
  well-formed input. One-beat runts from the DAS or an ack in every cycle
  from the generator raise `MBT_EVT_RUNT` or `MBT_EVT_ACK_UNKNOWN` (and
  `MBT_EVT_ACK_LATE`) in every cycle. A flood from one source fills the
  event FIFO, and floods from both make their unit queues drop events too
  (`reg_event_flood`). Every such drop is counted in `EVT_DROPS` and sets
  `INT_STATUS.EVT_OVERFLOW`. Limiter and checker events are never dropped
  before the FIFO. The own events of the register unit keep a place in the
  round robin, so under a flood a refused APB access still completes within
  24 wait states (19 in the minimum build, the ECG events taking a slot of
  the own place), and commit done and rotation close events are not lost
  before the FIFO. In a full FIFO they are dropped and counted like the
  rest. A resend event that the link overwrites in its own buffer under
  acks in every cycle is not counted. No top-level test drives such a
  flood through ingest or the link.
- Left from review as they are: a 17 × 19-bit constant multiply in one stage
  of `mbt_mod`; hazards that rest on records at least 16 cycles apart and
  are guarded by a comment and an assertion only (the solve restart in
  `mbt_fit_solve`, the shared multipliers of `mbt_mod`, the shared heat
  pipelines of limiter and checker); the limiter's path for an
  outstanding record at a snapshot cannot be taken.
- Names outside the house style. The shared
  blocks `mbt_fifo`, `mbt_ram_sp`, `mbt_step_mul`, `mbt_crc32_step` and
  `mbt_rst_sync` keep their generic port names, because every unit
  connects to them, and the FIFO, the RAM wrapper and the step multiplier
  also their internal names. The generated tables keep the names their
  generators write. The bound checker `mbt_reg_sva` keeps short port names
  of its own (`attached`, `armed_state`), and the APB block's class and
  state constants (`C_NONE`, `A_IDLE`) carry no unit prefix.
- Style passes are checked by an eqy run of each unit against the code
  before. The limiter and checker decay and heat bound modules were found
  equal in 366 and 629 partitions. The pass over the other units was
  proved in every partition for the register unit (1,134), angle (71),
  log (420), z reference (1,628), fit (213), view join (672), the top
  level with the units as black boxes (1), the organ window (37) and the
  shared FIFO, RAM wrapper, step multiplier, CRC step and reset
  synchronizer (15, 49, 9, 65 and 2). For the whole modulation unit eqy
  did not finish the two partitions that hold its shared multipliers (86
  of 88 proved), so that unit is not proved by eqy. Its only changed
  module, the organ window, is proved alone, and a Yosys `equiv_struct`,
  `equiv_simple` and `equiv_induct` run of the whole unit against the code
  before found all of its 3,496 equivalence points equal. The pass over
  the limiter and checker history, the checker's safe-state block, the
  link and the register unit's event block was proved in every partition
  for the limiter (793), the checker (1,695), the link (1,945) and the event
  block (650). The limiter and checker runs cut the budget ring to 16
  entries, as the mutant proofs do. The pass that put the register unit's
  last 32 module-local names under the unit prefix was proved for the whole
  unit (top `mbt_reg`, modules kept as a hierarchy, memories mapped) in
  every one of its 2,611 partitions. The settings of the earlier run of
  1,134 partitions are not kept in the repository, so the two counts are
  not compared. The heat bound modules of limiter and checker, whose
  partial products and sums now take named widths, were found equal to the
  code before in 15 and 98 partitions, and the z reference core, whose
  index and rounding constants are now named, in 912 partitions with the
  unchanged RAM wrapper read as a black box. The checker, whose heat test,
  failure event data and event slot sums now take named pad widths, was
  found equal to the code before as a whole unit (flattened, budget ring
  cut to 16 entries, memories mapped, smtbmc with yices at depth 8) in
  all of its 1,933 partitions. Lint, the format check, the elaboration
  check, the 39 limiter and checker unit tests and the 22 checker and
  safe-state proofs of `make formal` passed on it.
- `top_latency` takes the largest latency over every top-level test,
  including `top_safe_offsets_ready_low_default`, which holds command ready
  low, so its 112 cycles are not a ready-high figure. The proved bound with
  ready high is 104 cycles (`lat:top_latency:bound`).
- CI time: on two cores the whole of `make ci` took 74 minutes, inside the
  120 minutes of CI but above the half hour the requirements aim at (see
  Running the checks).
- The fit's solve uses four shared multipliers, not three, because three
  would need 17 steps against the initiation interval of 16.
