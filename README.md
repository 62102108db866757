# Ovalle-FRB

Ovalle-FRB is a four-beam real-time fast-radio-burst search engine for the digital backend ASIC of a large radio array. It takes 8-bit filterbank spectra of four beams over AXI4-Stream, normalizes them, removes RFI, decimates them into five time resolutions, dedisperses every beam and resolution with one shared FDMT engine over a banked SRAM state memory, matched-filters every DM trial, clusters the detections, raises a bounded-latency trigger and writes candidate records into a host ring over AXI4. It runs on one 600 MHz clock in ASAP7 and is configured over APB4.

## 1. Block diagram

```
           +--------+   +------------+   +-----+   +--------------+   +-----------+
 s_axis -->| ingest |-->| norm_stats |-->| rfi |-->| norm_requant |-->| decimator |--+
           +--------+   +------------+   +-----+   +--------------+   +-----------+  |
               |   round time queue                                      ^   |  jobs
               +---------------------------------------------------------+   v
  +---------+   +---------+   +------+   +------+   +-----------+       +-----------+
  | trigger |<--| cluster |<--| peak |<--|  mf  |<--| dd_engine |<----->| state_mem |
  +---------+   +---------+   +------+   +------+   +-----------+       | 16 banks  |
    trig_*           |                                                  +-----------+
                     +--> dma --> m_axi (host ring)
  APB4 --> regs: shadow, pending and active configuration, plan banks, counters, irq
```

## 2. Features

- Four beams of 1,024 channels at 16,384 spectra per second on a 64-bit AXI4-Stream input with a registered input stage.
- Rounds assembled by sequence number, with handling of late, duplicate and wrong-length packets, gap fill, lost beams and resynchronization, and 64-bit sample-clock timestamps.
- Rounds closed at full-rate pace when the input falls idle, so the pipeline runs on after a source stops.
- Per-channel running mean and variance with seeding and variance floors, z-score through a shared pipelined reciprocal square root, zero-DM subtraction and 4-bit requantization.
- RFI excision by static channel masks, channel clip, spectrum clip against the zero-DM series' own statistics and spectral kurtosis over blocks of up to 16 spectra.
- Five resolutions (x1 to x16), each requantized to the base noise level and searched over 1,024 of its own samples.
- Plan-driven integer FDMT with four lanes shared by every beam and resolution, a level FIFO, rings of 2^k or 3 x 2^k words, a hazard scoreboard that holds a LAG-0 ring read behind an in-flight write of its ring, and per-stream warm-up.
- State memory of 16 single-port banks with an invertible XOR address hash, per-bank write buffers with forwarding and a fixed read delay of 10 cycles.
- Every SRAM macro clocked through a clock gate enabled by its own access, so an idle or sleeping macro sees no clock edge.
- Plan compiler that corrects the rounding of its children at every merge and gives per-trial noise seeds and per-width noise factors.
- Matched filter with ten boxcar widths from 1 to 32, statistics taken from the value leaving a 31-deep history and held off after a candidate crossing, so that a repeating burst keeps its S/N.
- Local maxima over DM that are not below their trial's S/N at the previous step, each with the run of adjacent trials within 1/16 of its S/N, or of its amplitude from S/N 32 up.
- Friends-of-friends clustering across resolutions into one record per event, with a delay reach that grows with the narrower of the point's box and the cluster's widest box, so that the local maxima of one wide pulse join while a narrow event beside it keeps its own cluster. An event is reported at its coarsest-resolution member within a quarter of the peak S/N, and of bright members (S/N 32 and above) of one resolution at the one of highest amplitude, which the scatter of the per-trial noise estimates does not move. The trigger comes from the cluster peak after a hold, and follower clusters take bursts that start after a triggered peak.
- 32-byte candidate records written into a host ring over AXI4, with in-order publication, up to four bursts outstanding and a drain after errors.
- APB4 control with shadowed configuration taken at a round boundary, banked plan and mask windows, 20 saturating counters, eight interrupt sources, per-beam and per-resolution clock gating and SRAM sleep.

## 3. Sizes

All sizes are top-level parameters fixed for the chip (N_CHAN = 1,024, N_DM = 1,024, STREAM_WORDS = 331,776). Every simulation and formal proof runs the same RTL at the test size (N_CHAN = 64, N_DM = 128, STREAM_WORDS = 6,144). `make synth` synthesizes the chip size.

`make pnr` lays the block out unit by unit from one configuration and one SDC, because the whole block is past the flow's practical size. Units under 40,000 cells are laid out at the test size, and the larger units at reduced sizes (`PNR_PARAMS_<unit>` in the Makefile), each of which keeps every pipeline stage and every kind of memory. ovf_rfi keeps the test size, because its smaller sets save under a tenth of its cells. The reasons for each size are given in the implementation document (section Layout sizes).

ovf_dd_engine and ovf_mf exceed the machine's memory at every size that the RTL accepts, so each module of their hierarchy is laid out alone at the unit's layout size (`SUB_BLOCKS_<unit>`), and the logic of each unit's own top module is laid out as one more block (ovf_dd_engine_glue and ovf_mf_glue), the unit's netlist with those modules cut out and their nets made ports. The logic of ovf_top around its units (reset synchronizer and round time queue) is laid out the same way as ovf_top_glue at the test size.

The layout sizes of the larger units are listed below.

| Unit | Layout parameters |
|---|---|
| ovf_decimator | N_BEAM 4, N_CHAN 128, N_DM 128, STREAM_WORDS 6,144 |
| ovf_state_mem | N_BEAM 2, N_CHAN 64, N_DM 64, STREAM_WORDS 1,536, SM_LANES 2, SM_BANKS 4, SM_WBUF_DEPTH 4 |
| ovf_cluster | N_BEAM 2, N_CHAN 64, N_DM 128, STREAM_WORDS 6,144 |
| ovf_dd_engine (as modules) | N_BEAM 2, N_CHAN 32, N_DM 64, STREAM_WORDS 1,536 |
| ovf_mf (as modules) | N_BEAM 2, N_CHAN 32, N_DM 32, STREAM_WORDS 512, and N_DM 512 for ovf_mf_tables |

The layouts of the units and modules run several at a time through `scripts/run_pnr.py`, largest memory first. A layout starts when its memory (`PNR_MEMORY_<unit>`, the peak of its measured run plus about 10%) and its router threads (`PNR_CORES_<unit>`) fit in what the running layouts leave of `PNR_MEMORY` and `PNR_THREADS`, which default to the machine's memory less 1.5 GB and to every core. A layout larger than either budget runs alone, as ovf_cluster (25 GB) does on a 24 GiB machine. Every layout runs even after another fails, each logs to `build/pnr/run/<unit>.log`, and `make pnr` fails if any flow fails or any layout misses a sign-off check. `PNR_UNITS` picks a subset, and `PNR_ARGS=--dry-run` prints the start order and lays out nothing.

A unit's flow folders are cleared before its layout whenever the hash of its parameters, sources, includes, configuration, SDC and flow scripts differs from the stamp of its last layout, or no stamp exists, so the first `make pnr` in a work area lays out every unit and module. The whole `make pnr` has not been run as one command. Replaying the wall times of the units' and modules' own runs (`make pnr-<unit>`) through the start order of `scripts/run_pnr.py` gives an estimate of about 11.8 h on 8 cores and 24 GiB, of which ovf_cluster runs alone for about 3.5 h.

## 4. Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices, lcov, Icarus Verilog, Python 3.11 with cocotb 2.1.0, pytest, pytest-xdist 3.9.0 and NumPy, and the OpenROAD flow scripts for ASAP7 in `FLOW_HOME`. The test command is `make test`. CI runs `.ci/run` on a fresh clone, which installs the Python packages from PyPI and any missing tool that Debian packages, and then runs the steps below. SymbiYosys and the slang front end are not packaged by Debian, so they must come with the machine.

```
make lint
make test
make elab
make coverage
make formal
make mutants
```

The make targets are listed below.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang at the chip size and the test size, with the waivers of `rtl/lint_waivers.vlt` |
| `make test` | model tests, unit tests and the short top-level scenarios on fixed seeds, from random initial state with assertions and coverage on, on `TEST_JOBS` pytest-xdist workers (default 4), the top-level scenarios as parallel processes of one build (`OVF_TOP_JOBS`) |
| `make test-long` | both sensitivity grids, the false-alarm scenario and seeds 3 to 6 of the host-ring stress |
| `make elab` | Yosys elaboration, failing on latches other than clock gates, loops, undriven and multiply driven nets |
| `make coverage` | merges the coverage data of the last `make test` and fails below 90% of lines or branches or on a missed cover point |
| `make formal` | the SymbiYosys proofs of `dv/formal`, failing on any result other than a pass |
| `make mutants` | the 30 drawn mutants of `dv/mutants/mutants.tsv` against their unit tests |
| `make synth` | chip-size synthesis with the hierarchy kept (`SYNTH_HIERARCHICAL=0` flattens it, `TOP` and `FILELIST` select one unit), failing on negative slack |
| `make pnr` | the layout of every unit and module, several at a time within the machine's memory and cores, failing if any flow fails or any layout misses a sign-off check (`PNR_UNITS` picks units, `make pnr-<unit>` lays out one, `make pnr-sub-<unit>` the modules of a split unit, `make pnr-synth-<unit>` synthesizes one) |
| `make power` | switching activity of test_pulses_full_rate and report_power of each unit (`make power-activity`, `make power-<unit>`, `make power-summary`) |
| `make gls` | test-size synthesis of `ovf_top` and the gate-level test from X (`make gls-sim` on a netlist already built, `make gls-rtl` on the RTL) |

`make test-long`, `make synth`, `make pnr`, `make power` and `make gls` run outside CI. The targeted faults of `dv/mutants/targeted.tsv` run outside CI with `scripts/run_mutants.py --table dv/mutants/targeted.tsv --all`.

## 5. Documents

The documents are listed below.

| Document | Content |
|---|---|
| doc/interface.rst | ports, formats, exact arithmetic, registers, contention outcomes, errors, sensitivity reference |
| doc/microarchitecture.rst | units, internal buses, pipelines, observation points |
| doc/design_review.rst | review findings, fixes and covering tests |
| doc/model.rst | the reference model and plan compiler |
| doc/verification.rst | test plan, coverage, formal proofs, mutants and test results |
| doc/implementation.rst | constraints, flow settings, synthesis, layout, power and gate-level results |
| sw/include/ovf_frb_regs.h | C register header |

## 6. Measured results

Every figure below names the make target or test that measured it, and the target is the requirements' figure. Figures are of the present RTL unless the row says otherwise. The machine was shared with other jobs during these runs, so wall times are longer than on an idle machine.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| lint at both sizes | clean | clean | `make lint` |
| elaboration | no unintended latch, loop, undriven or multiply driven net | 45 latches, all in clock gates, 0 problems | `make elab` |
| tests | pass | 274 passed and 21 strict expected failures (the scenarios of known issues 3 to 9 and eleven model tests of known issue 10), 2,133 s in the CI run | `make test` |
| CI run | about half an hour | 3,628 s, passed (tools 2, lint 48, test 2,133, elab 14, coverage 9, formal 451, mutants 971), on a fresh clone with an empty HOME on 8 cores shared with three layouts, the whole-chip synthesis and the gate-level test, which put it above the aim | `.ci/run` |
| top-level simulation speed | 50,000 cycles per second (aim) | 19,400 cycles per CPU second at full rate, plain build of older RTL (known issue 17) | test_top.test_sim_speed |
| spectra dropped, four beams at full rate, random AW, W and B backpressure | none | none (input stall, late, bad-packet and gap counters zero) | test_top.test_pulses_full_rate |
| host ring under random AW, W and B stalls with software service over APB | every record once in ring order, ring full honoured, at most four outstanding | met, seeds 1 and 2 in `make test`, seeds 3 to 6 in `make test-long` | test_top_host.test_host_ring_stress |
| trigger after the spectrum that completes the pulse at its widest box | within 64 spectra | every matching trigger within the bound, at most 48.4 spectra in test_input_stops_after_pulse, whose last rounds are idle closes, 23.8 in the other short scenarios and 20.9 in both grids. Pulses without a matching trigger are listed in known issues 1, 3, 4 and 5 | every top-level scenario with pulses and `make test-long` |
| trigger after every S/N at or above THRESH.TRIG at the matched filter (third invariant) | within 64 spectra of the crossing's round | missed in test_wide_pulse_position, test_bright_wide_pulses and test_bright_wide_pulses_x1_to_x8 (known issue 7), in test_wide_pulse_dm_bright and test_wide_pulse_dm_middle (known issue 36), in test_wide_pulses_x4 and test_wide_pulses_x1_to_x8 (known issue 9) and in both grids (known issue 2). No breach in any other short scenario, the false-alarm run or host-ring seeds 3 to 6, the largest 48.3 spectra in test_repeat_pulse and 41.7 in the false-alarm run, both on older RTL (known issue 18) | every top-level scenario but test_sim_speed |
| sensitivity, 38 pulses over DM, width and phase | mean at least 0.90 of the float64 optimum, none below 0.75 | mean 0.920 and lowest 0.777 narrow first, and mean 0.914 and lowest 0.792 shuffled | test_top_detect.test_sensitivity_grid and test_sensitivity_grid_shuffled (`make test-long`) |
| ratio to the exact-template matched filter | information | mean 0.881 narrow first, 0.872 shuffled | test_top_detect.test_sensitivity_grid |
| false events on pure noise | within a factor of two of about 100 expected | 130 against 100 at a threshold of 3.689 (27, 35 and 68 against 19, 29 and 52 by DM range), and all 162 triggers within 20.3 spectra of their cluster's peak | test_top_detect.test_false_alarm_rate (`make test-long`) |
| DM within one trial and time within one sample at the reported resolution | every pulse | missed by 2 of 16 pulses in test_pulses_full_rate, 1 of 8 in test_decimation_boundary, 2 of 8 in test_repeat_pulse, 7 of 23 in test_one_record_per_pulse, 8 of 8 in test_wide_pulses_x4, 6 of 6 in test_wide_pulses_x1_to_x8, 1 of 4 in test_wide_pulse_dm_bright, 2 of 4 in test_wide_pulse_dm_middle and 2 and 3 of 38 in the two grids (known issues 1, 3 to 6, 9 and 36). Met by all 20 bright 32-sample pulses of test_wide_pulse_position, test_bright_wide_pulses and test_bright_wide_pulses_x1_to_x8, and in every other scenario with pulses | every top-level scenario with pulses |
| trials equal to the model | every warm trial | equal in every scenario run | test_engine and the top-level observation point `eng_tr_*` |
| plan path-delay error, largest and mean | information | 0.99 and 0.28 samples at the test size, 1.49 and 0.35 at the chip size | dv/model/tests/test_plan.py |
| engine load of the compiled plan | within a round | 26,046 of 36,621 cycles (71%) at the chip size, 1,757 of 2,289 (77%) at the test size | plan compiler |
| coverage of the RTL | 90% of lines and of branches, every cover point hit | 99.3% of lines (3,790 of 3,818), 94.4% of branches (12,417 of 13,152), 15 of 15 cover points, 20 exclusions with reasons | `make coverage` after `make test` |
| formal proofs | pass, depth stated | 17 tasks pass, 14 unbounded and 3 bounded at 8 cycles (known issue 25), 451 s | `make formal` |
| mutants | every mutant killed or proved equivalent | 27 killed, 1 proved equivalent by eqy, 2 waived with reasons (`dv/mutants/waivers.tsv`), 971 s | `make mutants` |
| targeted faults outside the drawn 30 | information | 24 of 25 killed, T27 survives (known issue 26) | `scripts/run_mutants.py --table dv/mutants/targeted.tsv --all` |
| unit timing at 1,667 ps, slow corner, chip size | no negative slack | every unit meets, the tightest ovf_state_mem with 46 ps and ovf_norm_stats with 94 ps. ovf_mf has 122.59 ps (worst path from the trial bus's resolution into the stream age registers) and its module ovf_mf_snr alone 73.87 ps, ovf_cluster 346.9 ps and ovf_peak 425 ps. ovf_regs was synthesized before an access without a setup phase got its second wait state, and every unit but ovf_dd_engine, ovf_mf, ovf_peak and ovf_cluster without the port drive and load | `make synth SYNTH_HIERARCHICAL=0 TOP=<unit> FILELIST=<its file list>` |
| whole-chip timing at 1,667 ps, chip size | no negative slack | met with the hierarchy kept, +113.38 ps with 996,692 cells and 3,835 macros, worst path from the level FIFO's prefetch count through the issue stage's pop decision into the FIFO's entry count. Missed flat by 207.27 ps (TNS -175,292.81 ps, 982,580 cells), for information (known issue 18) | `make synth`, `make synth SYNTH_HIERARCHICAL=0` (flat) |
| layout | every unit routed, no DRC, slew or capacitance violation, no negative slack at WC and BC | 21 of 23 units and modules clean, 20 of them on the present RTL and ovf_mf_snr on the RTL before its amplitude output. ovf_state_mem and ovf_mf_ram route with no DRC, slew or capacitance violation and meet setup, but miss BC hold by 6.4 ps and 33.8 ps (table below, known issue 19) | `make pnr-<unit>` |
| power at WC, activity of test_pulses_full_rate from 0 to 2,700.5 us | reported | 174.674 mW for the 13 units at the test size on older RTL (ovf_peak from its layout and the others from netlists before placement), and about 764 mW estimated at the chip size (known issues 18 and 22) | `make power` |
| gate-level test from X | control outputs known after reset, one top-level test on the netlist | passed on the test-size netlist of the present RTL (1,031,175 cells with 272 macros). Every control output is known from the first cycle of reset in Icarus, and the whole test runs in Verilator on the same netlist (250,177 ns simulated in 1,934 s) with 336 warm trial blocks, the trigger, the record and 11 counters equal to the model (known issue 23) | `make gls`, `make gls-sim GLS_ARGS=--verilator` |
| macro memory at the chip size | reported | 279.3 Mbit (279,293,440 bits) in 3,835 fakeram macros | `make synth` |

Every layout below but those of ovf_state_mem, ovf_mf_ram and ovf_mf_snr was made before the present hold repair settings of ovf_state_mem and ovf_mf_ram (`syn/config.mk`, `syn/repair_buffers.tcl`) and before the present sign-off checks of `scripts/check_pnr.py`, and none of them has been laid out again since. Those repair settings leave the flow of every other unit as it was. The layouts are summarized below (`make pnr-<unit>`, slack in ps at 1,667 ps). The present SDC drives every input but the clock from a BUFx2_ASAP7_75t_R and loads every output with 4 fF. Cells, area, run times and memory are given in the implementation document (section Layout).

| Unit | Size | WC setup / hold | BC setup / hold | State |
|---|---|---|---|---|
| ovf_trigger | test | 718.2 / 25.5 | 932.5 / 38.3 | clean, present SDC |
| ovf_regs | test | 412.5 / 40.4 | 757.5 / 27.3 | clean, present SDC |
| ovf_norm_requant | test | 235.9 / 47.7 | 517.8 / 32.0 | clean, present SDC |
| ovf_norm_stats | test | 13.6 / 54.5 | 354.5 / 20.6 | clean, present SDC |
| ovf_peak | test | 139.8 / 63.0 | 404.6 / 16.8 | clean, present SDC |
| ovf_dma | test | 264.1 / 45.5 | 690.3 / 17.2 | clean, present SDC |
| ovf_dd_seq | engine layout | 21.9 / 23.1 | 336.1 / 26.3 | clean, present SDC |
| ovf_dd_lane | engine layout | 358.3 / 21.9 | 746.6 / 19.8 | clean, present SDC |
| ovf_dd_issue | engine layout | 22.0 / 51.1 | 325.1 / 27.2 | clean, present SDC |
| ovf_mf_box | mf layout | 274.9 / 29.9 | 702.6 / 21.6 | clean, present SDC |
| ovf_mf_snr | mf layout | 86.8 / 50.8 | 600.4 / 19.6 | clean, present SDC, RTL before its amplitude output |
| ovf_ingest | test | 225.0 / 70.8 | 433.8 / 25.5 | clean, present SDC |
| ovf_cluster | layout | 10.75 / 73.78 | 719.95 / 19.14 | clean, present SDC |
| ovf_decimator | layout | 94.2 / 57.8 | 647.2 / 13.0 | clean, present SDC |
| ovf_rfi | test | 58.0 / 53.0 | 355.6 / 0.01 | clean, present SDC |
| ovf_state_mem | layout | 379.2 / 26.2 | 675.9 / -6.4 | miss (BC hold), present SDC |
| ovf_dd_jobbuf | engine layout | 256.4 / 49.8 | 703.4 / 36.7 | clean, present SDC |
| ovf_dd_plan | engine layout | 199.9 / 134.3 | 407.6 / 28.7 | clean, present SDC |
| ovf_dd_bank_fifo | engine layout | 38.9 / 55.6 | 354.9 / 36.5 | clean, present SDC |
| ovf_dd_trial_out | engine layout | 244.6 / 78.5 | 533.5 / 40.3 | clean, present SDC |
| ovf_mf_stats | mf layout | 20.6 / 49.9 | 588.5 / 18.4 | clean, present SDC |
| ovf_mf_ram | mf layout | 435.3 / 56.6 | 618.1 / -33.8 | miss (BC hold), present SDC |
| ovf_mf_tables | N_DM 512 | 449.0 / 60.5 | 672.9 / 14.3 | clean, present SDC |

## 7. Known issues

Each line gives an issue and its reason. The top-level scenarios that miss a detection target are strict expected failures (`xfail_strict = true` in pytest.ini), marked in `dv/tests/top/test_top.py`, `test_top_rules.py` and `test_top_review.py`. Each mark excuses only the targets listed for its scenario in the verification plan, so any other failed check, a difference from the model, an assertion or the watchdog still fails it, and a scenario that starts to pass fails CI until its mark and its line here are removed.

1. In test_sensitivity_grid and test_sensitivity_grid_shuffled (strict expected failures for accuracy), 2 of 38 pulses in each order are reported outside one trial or one sample and have no matching trigger, because on a diagonal ridge the estimate's step is picked by noise. In the shuffled order a third pulse (delay 30, width 8) is reported 6 samples late at x8 with its trigger in place, because its cluster takes x8 boxes that still hold it 54 rounds after its end through the widest box of its x4 members, and the estimate prefers the coarsest member (LC-12).
2. Both grids (strict expected failures for the third invariant) break the 64-spectrum bound from a crossing of THRESH.TRIG to its trigger for 223 of 31,688 and 218 of 30,550 crossings, up to 76.9 spectra, because the hold counts from the peak and a wide or bright pulse crosses THRESH.TRIG long before its peak (R-5).
3. In test_pulses_full_rate (strict expected failure for trigger and accuracy), 2 of 16 pulses are reported 1.15 and 1.20 trials off at x4, the second also one sample early, and their triggers match no pulse. The first, a low-DM width-12 pulse, takes its estimate from its x4 member although its x1 and x2 points lie within one trial, and the second's estimate is one step early on a diagonal ridge.
4. In test_decimation_boundary (strict expected failure for trigger, sensitivity and accuracy), the second width-48 and width-96 pulses reach 0.66 and 0.52 of the optimum and the width-96 pulse (S/N 7.9) has no trigger, because wide low-DM pulses lose to three roundings that zero-DM subtraction does not cancel (verification plan, section Loss attribution). The same width-96 pulse is reported 5.71 x4 trials off (tolerance 4.1), because its whole faint ridge forms one cluster and noise picks the peak along it (LC-11).
5. In test_repeat_pulse (strict expected failure for trigger and accuracy), both width-16 pulses are reported 2 and 3 trials off and 3 samples early at x1, because their ridge runs diagonally and flat within noise and its ends span only one sample around the estimate (ER-2).
6. In test_one_record_per_pulse (strict expected failure for accuracy alone), every isolated pulse gives exactly one trigger and one record, but 7 of its 23 pulses of widths 5 to 9 at delays 4 to 40 are reported 1.1 to 3.6 trials off in DM, one also 2 samples early, as in known issues 3 and 5.
7. In test_wide_pulse_position, test_bright_wide_pulses and test_bright_wide_pulses_x1_to_x8 (strict expected failures for the third invariant alone), every bright 32-sample pulse gives one trigger and one record within one trial and one sample. Of their crossings of THRESH.TRIG, 7,310 of 21,461, 20,463 of 66,120 and 4,638 of 48,130 get their trigger later than 64 spectra (up to 122.2, 119.2 and 99.3), because each pulse crosses THRESH.TRIG at low trials long before it ends and the hold counts from the peak (R-5).
8. In test_early_close_in_pulse (strict expected failure, review finding FR-8), eight narrow pulses fill beam 0's cluster table while a pulse of delay 110 still crosses THRESH.TRIG, so its cluster closes early and the rest of the pulse opens a second cluster, which gives two triggers and two records.
9. In test_wide_pulses_x4 and test_wide_pulses_x1_to_x8 (strict expected failures for accuracy and the third invariant), every pulse of 64 to 96 samples gives one trigger and one record, but every record lies on its pulse's leading edge, 7 to 18 samples (x4 alone) and 6 to 21 samples (x1 to x8) before the pulse's end, because NORM_CTRL.SHIFT 4 takes such a pulse into each channel's running mean within about 16 spectra. Four of eight and five of six triggers report side lobes 35 to 46 trials below the pulse, whose S/N reaches THRESH.TRIG and stands for TRIG_HOLD before the pulse's own trial peaks. In the two scenarios 377 and 97 crossings get their trigger later than 64 spectra (R-5).
10. Review findings of the estimate and clustering rules stay open (design review document): ER-2 (a diagonal ridge moves the trial by 2), ER-6, R-7 and AR-3 (a cluster that links two events reports one event's position with the other's S/N), ER-7 (a passed-over coarser member is forgotten when the peak rises), R-2 (two maxima of one step within 1/32 report a trial between them), R-3 (a weak second burst joins a triggered cluster without a trigger), R-4 (a long scattering tail can give a follower cluster with a second trigger and record), R-5 (a rising peak restarts the hold, so the trigger latency has no bound), R-6 (S/N saturated over more than 13 trials biases the trial low and can split a pulse), R-11 (wording), AR-1 (below S/N 32 the scatter of the noise estimates still picks the position, so on the model only 35 of 75 bright wide pulses of S/N 25 to 32 are in place) and AR-2 (a bright cluster's member of highest amplitude ranks behind every member of S/N 32 and above when its own S/N is below 32). ER-2, ER-6, ER-7, R-2, R-3, R-5, R-6 and AR-1 to AR-3 have strict expected-failure model tests.
11. SEED and FACTOR leave out the decimator's rounding, so the S/N of low-DM boxes at x2 and coarser is reported about 6% high (14% for the wide boundary pulses).
12. The normalizer does not clip during its warm-up of 2^NORM_CTRL.SHIFT spectra after a blank, so RFI in that time enters its statistics in full.
13. A wide low-DM pulse has two S/N peaks after zero-DM subtraction, at its leading and trailing edges, and TRIG_HOLD = 16 is shorter than the gap between them, so the trigger can report the leading edge.
14. Where a plan's trials are closer than one sample of delay (the 31-sample plan of the shorter scenarios), the accuracy check takes one sample of delay as the trial, because no plan resolves DM more finely than its sample. The shorter scenarios run LINK_DELAY 8, although the interface specification (section Clustering) gives about 32 for the 31-sample plan.
15. When a beam or resolution is enabled again in the middle of an x2 to x16 sample, the first job's samples differ from the model, because the RTL's accumulators are clock gated and the model's are not. That job is blanked, so no output changes, and the scenario that tests the wake is aligned to x16 boundaries.
16. The normalizer holds the ingest's output briefly at an epoch change, so a source running ahead of the ingest's pace at a commit can count a few cycles in CNT_STALL although the job queue is not full.
17. The top level simulates at 19,400 cycles per CPU second in a plain build of older RTL (known issue 18), short of the 50,000 aim, and `make test` builds with coverage, which is 3% to 35% slower and needs about 2.8 times the memory per build.
18. Older RTL in this README means RTL from before the idle close, the LAG-0 hold, the own run ends of ridge rule 2 and both delay reaches of the link test (LC-8 and LC-10). The flat whole-chip synthesis (`make synth SYNTH_HIERARCHICAL=0`) misses by 207.27 ps (TNS -175,292.81 ps) on the present RTL, on a path of 30 cells from the level FIFO's bank read index into the address of one of its fakeram7_256x32 macros. That path lies inside ovf_dd_engine, whose own flat synthesis meets with 118 ps. The flat figure is given for information, because the sign-off figure before layout is that of `make synth`, which keeps the hierarchy and meets on the present RTL, and the block is laid out unit by unit.
19. `make pnr` does not pass. ovf_state_mem and ovf_mf_ram route with no DRC, slew or capacitance violation and meet setup at both corners, but miss hold at BC, each after a second run at a port latency taken from its measured tree. ovf_state_mem misses by 6.4 ps (TNS -18.0 ps) at 13 write-data pins of its macros, paths inside the unit that hold repair left at least 20 ps above zero after global routing and that detailed routing brings below zero. Every port path of it meets at 265 ps, while at 600 ps and 450 ps its outputs missed by 44.1 and 39.0 ps. ovf_mf_ram misses by 33.8 ps (TNS -6,409 ps) on 334 outputs at 340 ps, because hold repair buffers them against an estimate that puts its flops about 100 ps later than the routed tree (implementation document, section Constraints). A run at 240 ps, which lies inside the routed spans, stopped in clock tree synthesis at the hold-buffer limit for the same reason. A larger hold margin, as on ovf_dd_plan, has not been run on either unit. ovf_mf_snr is clean on the RTL before its amplitude output. On the present RTL it reached global routing, and its detailed router was stopped so that ovf_cluster's, which took 22.7 GB, could finish, so it has not been routed from the present RTL. Every other unit and module is clean at WC and BC with the present SDC, among them ovf_rfi at its port latency of 300 ps with a BC hold slack of 0.01 ps on the output rfi_valid.
20. The port timing of a unit stands for a neighbour whose tree has the unit's port latency, and no unit has been taken through the whole chip's clock tree. ovf_cluster's layout keeps the default 60 ps while its per-slot gated tree reaches its sinks 235 to 528 ps from the clock port (7,030 hold buffers after clock tree synthesis), and ovf_peak keeps 60 ps with a tree of 105 to 236 ps. ovf_state_mem uses 265 ps, between its routed flop trees (294 to 350 ps at WC, 164 to 212 ps at BC). ovf_mf_ram uses 340 ps, between its flop trees as estimated after clock tree synthesis (383 to 439 ps and 248 to 292 ps) and above its routed ones (268 to 299 ps and 152 to 172 ps), so its outputs miss hold (known issue 19). ovf_dd_plan and ovf_mf_tables, whose present trees reach their flops 248 to 316 ps and 150 to 359 ps from the port (WC), use 240 ps, and ovf_rfi uses 300 ps.
21. The state memory is laid out at two beams, two lanes, four banks and write buffers of four entries. `make formal` proves it at those lanes and that depth with two rows per bank, because the bank proof cannot look into the fakeram7_2048x39 macros of the layout's depth, and `make test` runs the layout size in the flop mapping of the RAM wrapper.
22. Power comes from netlists before placement for every unit but ovf_peak, so their switching and clock power is low, and the chip-size figure is an estimate from the test-size dump and the synthesis counts. ovf_peak's figure is of its old-SDC layout, and in the dump's window only four records reach the DMA.
23. The gate-level test runs one resolution on the 31-sample plan, so the other four resolutions, the RFI flags and DMA backpressure have not run as gates. Icarus checks only reset on the netlist, because it runs about one cycle per second there. Verilator settles a combinational loop across the library wrappers of ovf_dd_engine and ovf_state_mem (eng_sm_rd_valid to sm_rd_stall) by iterating, because a wrapper hides that sm_rd_stall is a register.
24. The X check of test_reset_release cannot fire in Verilator, which is two-state, so only the gate-level test in Icarus checks the control outputs from X.
25. The state-memory stall bound is proved at two lanes, because at four lanes abc pdr gave no result in 8 minutes, so there it is checked only in simulation (`a_stall_bounded`). That the bank proof justifies the slots proof's bank contract is argued, not machine-checked. The level FIFO order and hazard scoreboard proofs are bounded at 8 cycles.
26. Targeted fault T27 (ovf_mf_tables takes its factor bank one stage early) survives every matched-filter test and test_plan_change_in_flight. The rule that makes it harmless is proved by `make formal` (job mf_bank) and asserted in ovf_mf_chk, but that the rule leaves the ports unchanged is argued from the RTL, and eqy cannot decide it because the bank select is a free input of ovf_mf_tables, so T27 is neither proved equivalent nor waived.
27. The macro mapping of the RAM wrapper, with its macro clock gates, runs in `make test` only in the macro cases of test_sram_sp, because the other benches use the flop mapping. The unit tests of ovf_peak, ovf_norm, ovf_rfi, ovf_state_mem, ovf_dd_engine, ovf_mf, ovf_dma and ovf_ram_fifo and test_beam_sleep_and_wake passed in the macro mapping outside CI, and test_pulses_full_rate failed there only as in known issue 3, with the same log as in the flop mapping.
28. The checker of the RAM wrapper (`ovf_sram_sp_chk`) is armed from its second clock edge rather than the first reset, because `ovf_sram_sp` has no reset. Every bench asserts reset before the first edge.
29. The state memory uses 36% of its macro bits, because 14-bit words sit in fakeram7_2048x39 macros, the only deep macro of the platform (implementation document, section Macro memory).
30. The XOR hash spreads 2^k strides without conflict, but 3 x 2^k strides on all four lanes stall 11% to 15% of cycles in the state-memory test.
31. The DMA's record FIFO moves at most one record every two cycles while records wait in its RAM, because a record costs a RAM write and a read. Only the head drop (ring full or DMA disabled) can fall behind arrivals, and every record is still written or counted as dropped exactly once.
32. The peak finder's previous-S/N RAMs are not reset, because the specification has every stream run a blanked step before its first live one.
33. The idle close counts owed closes in 9 bits. If closes stayed owed through several idle stretches with the output held throughout, the count could pass IDLE_FILL_MAX, which ovf_ingest_chk asserts against rather than saturating, because saturating would drop closes.
34. The engine tells rings apart by their base, so its hold of a LAG-0 read relies on the rings of a stream not overlapping, which the plan format states and the plan compiler ensures.
35. Bright wide pulses at high DM are reported well below the float64 optimum. On the model, which the RTL equals, the four 32-sample pulses of test_wide_pulse_position (2.1 to 2.3 sigma a channel-sample on trials 105 to 123, optimum 77 to 87) reach 0.77 to 0.82 of it, and such pulses on trials 96 to 127 reach as little as 0.73. The normalizer, still at its warm-up shift of 8 some 400 spectra after the blank, takes the pulse into each channel's mean and variance and passes about 84% of its amplitude. The negative wing that zero-DM subtraction leaves on the pulse's own trial ahead of the pulse enters the matched filter's mean and variance, because those steps are not crossings. With both steps exact, the chain reaches 0.97. test_wide_pulse_position does not judge sensitivity, and the sensitivity grid (S/N 20 and 40) is not measurably affected.
36. In test_wide_pulse_dm_bright and test_wide_pulse_dm_middle (strict expected failures for accuracy and the third invariant), every 32-sample pulse at trials 96 to 127 gives one trigger and one record, but 1 of 4 bright pulses (S/N 62.9 to 72.4) and 2 of 4 middle pulses (S/N 32.5 to 38.5) are reported 2 to 5 trials off and 2 to 4 samples early. The estimate of such a pulse is a single point of a ridge whose amplitude stays within 0.6% over several rounds, so noise picks a point before the pulse's end, and below AMP_GATE the point at the pulse's end ranks by S/N, so an earlier point whose S/N lies just above the gate takes the estimate (AR-2). The specification, the reference model and the RTL of the estimate must change together to mend it, and ovf_cluster must then be laid out again. Their crossings of THRESH.TRIG miss the third invariant as in known issue 7 (R-5).
