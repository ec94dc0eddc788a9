# Maybole-ATCM

Maybole-ATCM is an automatic tube-current modulation controller for CT. It
reads a preview of every projection from the DAS, predicts the attenuation of
the view d views ahead, and commands the X-ray generator's tube current for
that view over a byte-wide link. Every command is held within the current,
power, anode-heat and one-rotation dose limits of the active kV, and a
diverse checker recomputes those limits before a frame leaves the block.

The block is hand-written Verilog-2005 (top module `mbt_top`, one 333 MHz
clock) with a SystemVerilog testbench and a Python reference model.

## Block diagram

```
 DAS preview ─► ing ─► log ─► red ───────────► join ─► fit ─► mod ─► lim ─► chk ─► glk ─► command bytes
                 │                              ▲                     ▲ │     ▲      ▲
                 └─ record ─► ang ─► zrf ───────┘                     └─┴─────┘      │
 readback / ack ─────────────────────────────────────────────────────────────────────┘
 APB4 ◄──► reg ─► configuration, gain and z tables, events, irq      safe_state ◄── chk
```

| Unit | Function |
|---|---|
| ing | view framing, CRC-32 at 32 bits per cycle, gain and offset correction, bad-channel replacement |
| log | ln(I0/I) in Q4.12 from an interpolated table, cubic water beam-hardening correction |
| red | per-row-group sums, largest 9-channel boxcar mean, axial or helical metric |
| ang | angle unwrap, rotation boundary, mean increment, predicted angle, sin 2θ and cos 2θ |
| zrf | couch prediction and interpolated scout z profile |
| fit | sliding harmonic fit over half a rotation with exact running sums, opposite-view blend |
| mod | exponential modulation law, z factor, organ-dose window |
| lim | slew, min, max, power, anode heat and one-rotation budget in a fixed priority |
| chk | diverse recomputation of every cap, watchdogs, safe-state machine |
| glk | frame build with CRC-32, ack deadline with one resend, readback monitor |
| reg | APB4 map, validation and commit at a rotation boundary, event FIFO, interrupt |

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
  scout z reference for helical scans.
- Modulation by mA_ref · zref · exp(γ(p_pred − p_ref)) · w(θ) with an
  angular organ-dose window.
- Slew, min, max, power, anode-heat and one-rotation budget limits in the
  limiter, each recomputed by a diverse checker with its own history.
- Safe state within 8 cycles of any cause, with only the fallback current
  sent until software clears it.
- 16-byte command frames with CRC-32, ack deadline with one resend, readback
  monitor with a loop latency of up to 511 frames.
- APB4 registers with shadow sets committed at a rotation boundary, commit
  validation, a 32-entry event FIFO and an interrupt.
- Five build parameters (organ window, z reference, opposite view, beam
  hardening, readback monitor). The minimum build has all five at 0.

## Running the checks

CI runs `.ci/run`, which installs the distribution packages that are missing
and then runs the test command

```
make ci
```

which is, in order, `make lint`, `make test`, `make elab`, `make formal`,
`make mutants` and `make coverage`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and the minimum build |
| `make test` | every unit and top-level test in both builds, closing with `N passed, N failed` |
| `make elab` | Yosys reads the design, fails on a latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the link, fit, limiter and checker harnesses |
| `make formal-long` | the proof that takes about half an hour, run before a release |
| `make mutants` | the mutant rows of the units in `dv/mutants/ci_units.txt` |
| `make coverage` | line, branch and cover-point coverage of the whole suite |
| `make model` | the Murphi model of the link (needs the `rumur` package), outside CI |
| `make synth`, `make synth-unit UNIT=<u>` | ASAP7 synthesis and slow-corner timing, outside CI |
| `make pnr` | layout unit by unit from `syn/config.mk` and `syn/constraints.sdc`, outside CI, see `doc/implementation.rst` |

A test passes when it exits 0 and prints a line starting with PASS. Tests
listed in `dv/known_issues.txt` are reported separately and do not fail the
run; the list is empty at present.

## Measured results

Each figure names the make target and test that measured it. Timing figures
are cycle counts, taken from simulation.

| Figure | Requirement | Measured | Measured by |
|---|---|---|---|
| Latency, last sample beat to first frame byte, command ready high | at most 192 cycles | 98 cycles, over 72,338 views of every top-level test | `make test`, `top_latency` |
| Preview TREADY outside reset | never low | never low at one beat per cycle, 1,024 × 8 and 16 × 1 | `make test`, `ing_full`, `ing_small`, every top-level test |
| Log accuracy | within 2^-10 of float64 | worst 0.13 of 2^-10 on the table-segment grid | `make test`, `log_accuracy` |
| exp accuracy | within 2^-11 relative | worst 2.4e-5 relative (2^-15.3) on the segment grid | `make test`, `mod_exp2` |
| Fit against numpy.linalg.lstsq | within the specified bound | worst 0.15 of the bound, W from 8 to 2,400 | `make test`, `fit_lstsq` |
| Prediction, centred ellipses 1.0 to 2.5, lookahead 8, default build | 95 % within 0.05 | 100 % (4,768 of 4,768 views) | `make test`, `top_prediction_default` |
| Prediction, same phantoms, minimum build | reported | 68.7 % (3,277 of 4,768) | `make test`, `top_prediction_minimum` |
| Prediction, off-centre ellipses (35, −20) mm, default build | reported | 10.7 % at ratio 1.5, 11.6 % at 2.5 | `make test`, `top_prediction_default` |
| Line and branch coverage | 90 % | 99.7 % of lines, 98.9 % of branches, 94 of 94 cover points | `make coverage` |
| Setup slack before placement, 333 MHz, slow corner | no negative slack | +318 ps for the full design (278,009 cells), every unit alone positive | `make synth`, `make synth-unit` |

The full-design synthesis ran before the last changes to the link's ack
table, which was timed again alone afterwards (+1,226 ps). The top-level
tests compare every frame byte for byte with the reference model in both
builds. The model also decides the off-centre prediction
misses, which are listed by seq and error in the test log.

## Known issues

- Off-centre ellipses: in the fan-beam phantoms of the model an object off
  the rotation axis adds a first harmonic to the metric, which neither the
  2θ fit nor the opposite view can follow, so the prediction misses the
  0.05 figure on most views (10.7 % and 11.6 % within). The figure is met on
  centred ellipses. A predictor with a first-harmonic term is not built.
- Proofs that did not finish and are not in `make formal`: the limiter and
  checker cap proofs at depth 44 (`lim_caps.sby caps2`, `caps16`,
  `chk.sby caps2`, `caps16`; the `*_short` tasks at depth 24 pass), the heat
  invariant proofs of both units (`heat` tasks), the heat bound with free
  coefficients (`lim_bound.sby free`), and the fit metric-sum induction
  (`fit_sums.sby metric`). The cap proofs fix N and use power-of-two heat
  coefficients. The link proofs are bounded (depth 40 and 45) with the
  command link always ready.
- Mutants: the rows of angle and limiter are not in `make mutants` yet.
  M09 (angle) and M19 (limiter) survive their tests; both are reset values
  of pipeline registers that are reloaded before use, but their eqy proofs
  did not finish.
- The checker's safe setpoint uses the limiter's heat-bound module, so a
  fault in that module is not caught by diversity. The checker's heat test
  itself is separate and exact.
- The command-above-cap cause cannot be reached at the top level with legal
  stimulus. It is tested in the checker's unit tests by injected commands and
  in the checker proofs.
- Layout: only `mbt_red` and `mbt_log` are routed, and both pass at both
  corners. `mbt_ing` fails hold on its input ports and RAM data pins, because
  the unit's port delays are given against the ideal clock while its clock
  tree is 194 to 354 ps deep. The other eight units and a gate-level
  top-level test are not run. See `doc/implementation.rst`.
- Per-rotation statistics are not built. Reduce keeps the row-group sums
  internally but has no port for them.
- Several unit reference models were written by the designer of the same
  unit. The top-level model was written from the specification alone.
