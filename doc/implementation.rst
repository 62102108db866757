==================================
Ovalle-FRB implementation
==================================

.. sectnum::

The block is laid out unit by unit with the stock OpenROAD flow on ASAP7, because the whole block is past the flow's practical size, and the logic of ovf_top around its units is laid out as a block of its own (section Sub-blocks). Every unit is run from the same configuration (``syn/config.mk``) and the same SDC (``syn/constraint.sdc``) with its own file list. The chip size is synthesized and timed with ``make synth``, but not laid out.

Layout sizes
============

Units under 40,000 cells are laid out at the test size (N_CHAN = 64, N_DM = 128, STREAM_WORDS = 6,144). Larger units are laid out at a reduced size of their own parameters (``PNR_PARAMS_<unit>`` in the Makefile), because detailed routing needs about 0.4 MB per cell (section Router memory). Each reduced size keeps every pipeline stage and every kind of memory, and the plan compiler fits its plan in the STREAM_WORDS given.

The table below gives each reduced size with the cells after synthesis at the test size and at the layout size (``make pnr-synth-<unit>``). The test-size figures of ovf_cluster and ovf_dd_engine and the layout-size figure of ovf_cluster were measured on older RTL, the first two before the registered slot strobes of ovf_cluster and the issue window of ovf_dd_issue, and the third before the link reach of ovf_cluster. The test-size figure of ovf_mf was measured before its best width was picked on the numerator-by-factor products.

================================  ==================================================  ==========  ===========  ======
Unit                              Layout parameters                                   Cells,      Cells,       Macros
                                                                                      test size   layout size
================================  ==================================================  ==========  ===========  ======
ovf_decimator                     N_BEAM 4, N_CHAN 128, N_DM 128, STREAM_WORDS 6,144  48,248      19,958       2
ovf_state_mem                     N_BEAM 2, N_CHAN 64, N_DM 64, STREAM_WORDS 1,536,   105,381     12,665       8
                                  SM_LANES 2, SM_BANKS 4, SM_WBUF_DEPTH 4
ovf_cluster                       N_BEAM 2, N_CHAN 64, N_DM 128, STREAM_WORDS 6,144   78,446      48,805       0
ovf_dd_engine                     N_BEAM 2, N_CHAN 32, N_DM 64, STREAM_WORDS 1,536    200,054     93,535       16
ovf_mf                            N_BEAM 2, N_CHAN 32, N_DM 32, STREAM_WORDS 512      368,042     143,539      24
ovf_mf_tables (module of ovf_mf)  N_BEAM 2, N_CHAN 32, N_DM 512, STREAM_WORDS 512                 5,765        44
================================  ==================================================  ==========  ===========  ======

The decimator's N_CHAN is raised to 128 so that its sum RAMs are macros as in the chip. The state memory runs two beams, two lanes, four banks and a four-entry write buffer, because the detailed router's memory follows the core that its macro row needs (section Router memory). Smaller sets fail a parameter check of the RTL (ovf_cluster needs N_BEAM of at least 2, ovf_mf N_DM above 24, ovf_rfi N_CHAN of at least 64) or grow the unit, because memories then fall under 4,096 bits and become flop arrays (ovf_dd_engine below N_DM 64). ovf_rfi keeps the test size (45,479 cells on older RTL, before its RAM stages), because its spectral-kurtosis and statistics logic is about 33,000 cells at every size. ovf_mf_tables is laid out at N_DM = 512, because at the unit's layout size its tables fall under 4,096 bits and become flops (70,304 cells), while at N_DM = 512 every table is a macro as at the chip size.

ovf_dd_engine and ovf_mf are past the machine's memory even at their smallest legal size, so each module of their hierarchy is laid out alone at the unit's layout parameters (section Sub-blocks).

Constraints
===========

One clock of 1,667 ps reaches every flop. The table below gives the values that every unit is timed with.

========================================  =====================  ====================================================
Constraint                                Value                  Reason
========================================  =====================  ====================================================
clock period                              1,667 ps               600 MHz
setup uncertainty                         50 ps                  jitter and skew left after clock tree synthesis
hold uncertainty                          10 ps                  as above
maximum input and output delay            500 ps                 30% of the cycle used by the neighbouring unit
minimum input and output delay            40 ps                  shortest path in the neighbouring unit, fast corner
port clock ``clk_io`` source latency      60 ps                  insertion delay of the neighbouring unit's tree
driving cell of every input but ``clk``   ``BUFx2_ASAP7_75t_R``  output stage of the neighbouring unit
load on every output                      4 fF                   a few input pins of the neighbouring unit and wire
========================================  =====================  ====================================================

The driving cell and the load are set in the SDC, because the flow adds them only to the constraints of its own synthesis mapping. Without them every input would be timed with an ideal edge and every output with no load. Every layout of section Layout was made with them. Layouts made with an SDC that lacked them are called old-SDC layouts in section Power.

The ports of a unit face flops of a neighbouring unit, and those flops sit behind a clock tree like this unit's own. The port delays are therefore given against a virtual clock ``clk_io`` of the same period, whose source latency stands for that tree. Source latency is used because network latency on a virtual clock is dropped once the flow propagates the clocks after clock tree synthesis. The trees of the units reach their flops between about 40 and 130 ps at the slow corner, and 60 ps lies between the fast-corner and slow-corner insertion delay of a small unit. ``OVF_IO_LATENCY`` moves the value for a unit whose tree differs much from it.

ovf_state_mem uses 265 ps. Clock tree synthesis balances its flops against the clock pins of its macro row, and its routed two-beam tree reaches the flops 294 to 350 ps from the port at the slow corner and 164 to 212 ps at the fast corner, so 265 ps lies between the two spans. At 600 ps, which was chosen on a layout of four beams and 16 macros whose tree reached its sinks 668 to 847 ps (slow) and 462 to 614 ps (fast), and at 450 ps, hold repair chained buffers on the outputs (nine on ``sm_rd_data[18]`` at 450 ps), and the routed outputs missed hold at the fast corner by 44.1 and 39.0 ps. At 265 ps every port path meets at both corners (README, section Known issues). Inside the unit, the write-data pins of its macros need a larger hold margin than the default (section Flow settings).

ovf_mf_ram uses 340 ps (``OVF_GATED_MACRO_UNITS`` in the configuration). Its macros are clocked through the macro clock gates, and with the gates resized to ICGx4 clock tree synthesis no longer delays its flop tree to the gated branches. Hold repair after clock tree synthesis works from placement parasitics, and these put the flops of this unit about 100 ps later than the routed tree does, mostly in the first buffer of the register tree (118.8 ps at the fast corner after clock tree synthesis, 46.5 ps routed). The table below gives the clock arrival at its flops at both stages. At 240 ps, which lies between the routed spans, the estimate left 2,370 endpoints short of hold, the inputs by up to 88 ps at the slow corner, and hold repair stopped the flow at its buffer limit after 3,972 buffers. At 340 ps, between the estimated spans, hold repair with the default margin of 20 ps met every endpoint before routing. The outputs then lost up to 54 ps from that estimate to the routed layout and missed hold at the fast corner by up to 33.8 ps (README, section Known issues), while the other endpoints kept their margin.

Hold repair on ovf_mf_ram therefore sees a hold uncertainty of 90 ps from ``clk`` to ``clk_io``, that is on the unit's outputs, in place of the SDC's 10 ps (``OVF_OUTPUT_HOLD_UNCERTAINTY``). Every endpoint keeps the margin of 20 ps, and the unit has the full buffer allowance (section Flow settings). ``syn/repair_buffers.tcl`` sets the uncertainty just before each hold repair and restores the SDC's value as soon as the repair returns, so the SDC that the flow writes and that sign-off reads is the constraint file's. A margin of 90 ps on every endpoint instead left 6,320 endpoints under it after clock tree synthesis when its buffers reached the full allowance.

==========  ===========================  ===============
Corner      After clock tree synthesis   Routed
==========  ===========================  ===============
slow (WC)   383 to 439 ps                268 to 299 ps
fast (BC)   248 to 292 ps                152 to 172 ps
==========  ===========================  ===============

ovf_rfi also clocks its ten macros through the gates, but clock tree synthesis does not delay its flop tree to them, and its routed layout reaches the sinks 149 to 337 ps from the port at the slow corner and 149 to 215 ps at the fast corner. At 60 ps its output ``nst_ready`` misses setup by 104 ps after clock tree synthesis and hold repair takes 3,624 buffers, and at 380 ps its outputs miss hold at the fast corner by up to 39.7 ps. The unit therefore uses 300 ps, at which its layout meets setup and hold at both corners, with 0.01 ps of hold slack on the output ``rfi_valid`` at the fast corner.

ovf_dd_plan and ovf_mf_tables use 240 ps. With their macro clock gates resized to ICGx4, clock tree synthesis no longer delays their flops to the gated branches. ovf_dd_plan's tree reaches the flops 248 to 316 ps from the port at the slow corner and 173 to 227 ps at the fast corner, and at 380 ps hold repair chained buffers on its outputs, and ``hdr_level_end``, which also takes ``act_bank`` through its read multiplexer, missed setup after global routing. ovf_mf_tables's tree reaches its flops 150 to 359 ps from the port, and at 380 ps its outputs missed hold at the fast corner by 41.4 ps. 240 ps lies below the slow-corner span of ovf_dd_plan and above its fast-corner span.

Three timing exceptions are stated, each with its reason in the SDC:

- ``rst_n`` of ``ovf_top`` is a false path, because it only reaches the reset synchronizer. A unit laid out alone gets ``rst_n`` from that synchronizer's last flop, so there it keeps its port delays, and recovery and removal are timed. ovf_top_glue, which holds the synchronizer, keeps the port delays on ``rst_n`` as well, so its layout also times recovery and removal at the synchronizer's first stage, which is stricter than the chip needs.
- ``test_en`` is held at 0 by case analysis, because it forces the clock gates open only while the scan clock is slow. The block is therefore timed in functional mode, and the gates' SE pins are constants rather than unconstrained endpoints.
- Before placement, resets are not buffered, so ``make synth`` times data pins only.

The synchronized reset drives asynchronous reset pins only. Each unit that must refuse input during reset gates its ready outputs with a registered out-of-reset flag of its own (microarchitecture document, section Reset) rather than with the reset net. No path from the reset therefore ends at a data pin, and the data-pins-only timing of ``make synth`` leaves out just the recovery and removal checks, which the unit layouts time.

Flow settings
=============

The flow runs with the settings below. Everything not listed keeps the platform's default.

========================  =============================================================
Setting                   Value
========================  =============================================================
synthesis front end       slang, ``SYNTH_ARGS = -noabc``, hierarchy kept for
                          ``make synth`` and ``make gls``, flattened for the unit
                          layouts and their power netlists
corners                   WC (slow) for the flow, WC and BC for sign-off
macros                    fakeram7 macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``
core utilization          40%
placement density         0.55
macro halo                2 um by 2 um
hold repair margin        20 ps (``HOLD_SLACK_MARGIN``), 70 ps on ovf_dd_plan, 50 ps on
                          ovf_state_mem
hold buffer allowance     100% of the instance count on ovf_dma, ovf_dd_plan,
                          ovf_state_mem and ovf_mf_ram, 20% elsewhere
output hold uncertainty   90 ps from ``clk`` to ``clk_io`` during hold repair on
                          ovf_mf_ram (``OVF_OUTPUT_HOLD_UNCERTAINTY``)
state memory core         68% utilization, aspect ratio 0.9 (height to width)
state memory macros       one row placed by hand (``syn/state_mem_macros.tcl``)
flop-memory units         30% utilization, placement density 0.45, one site of padding
                          on each side of every cell (ovf_ingest, ovf_norm_stats)
threshold voltages        RVT, with LVT added on ovf_dd_issue and ovf_mf_snr
                          (``OVF_LVT_UNITS``)
macro clock gates         ICGx4 before clock tree synthesis (``syn/macro_clock_gates.tcl``)
========================  =============================================================

At its layout size the state memory holds 8 fakeram7_2048x39 macros, which are 166.6 um high. Its core of about 216 um by 194 um (42,275 um^2) takes them in one row on its bottom edge and leaves a band of about 22 um for the cells above them (section Router memory). Banks 0 and 1 sit left of a channel of cells in the middle and banks 2 and 3 right of it, with the right group against the right edge of the core. Every macro stands upright or mirrored left to right, so that its clock, enable and address pins, which sit at the top of its pin edge, face the cells. The row is placed by hand because the macro placer turns macros upside down to bring their read data pins up, which leaves their clock pins far from the nearest cell row and breaks hold at the address pins.

The clock gate wrapper instantiates ICGx1, the smallest gate, because clock tree synthesis buffers the fan-out of a gate that clocks flops. A gate in front of a macro drives the macro's clock pin alone (25 fF), and clock tree synthesis adds no buffer after it, so an ICGx1 there reaches 514 ps of slew at WC against the library's limit of 320 ps. Before clock tree synthesis the flow therefore resizes every ICGx1 whose gated clock reaches macro pins only to ICGx4, which stays within the limit up to 92 fF, and the detailed placement after clock tree synthesis legalizes the wider cells. The netlist of synthesis and the gate-level test keep ICGx1, which has the same function.

ovf_dd_issue is laid out with the LVT cells of the platform beside the RVT cells. Laid out alone, the module holds a combinational path from ``lf_total`` to ``lf_pop``, and the SDC charges it with both port delays, which leaves 617 ps for its logic. In the engine this path runs from register to register through the level FIFO. With RVT cells only, the repairs after clock tree synthesis and global routing find no move on its chain of OR gates and the routed layout misses setup on it. With LVT cells available the routed layout meets at both corners. The LVT cells add leakage to this module only.

ovf_mf_snr is laid out with LVT cells beside RVT for the same reason. It takes the factors of the ten widths at its ports and feeds them straight into the first partial-product stage of each width's product multiplier, so the 500 ps input delay and about 1.2 ns of multiplier logic share one cycle. In the matched filter the factors come from the registered read data of ovf_mf_tables through one copy multiplexer. With RVT cells only, its routed layout with the old SDC missed WC setup by 19.7 ps (TNS -33.7 ps) at two endpoints of width 7, both from ``sn_factors``, with every register-to-register path met.

ovf_dd_plan repairs hold with a margin of 70 ps and ovf_state_mem with 50 ps. At the margin of 20 ps the layout of ovf_dd_plan routes with no DRC violation and meets setup at both corners, but 163 of its outputs (``fetch_data``, ``hdr_level_end``, ``hdr_warmup`` and ``hdr_loaded``) lose about 45 ps of hold between global and detailed routing and miss hold at BC by up to 26.1 ps. ovf_state_mem loses up to 26 ps there on the write-data pins of its macros (``wd_in``), and at 20 ps 13 of them missed hold at BC by up to 6.4 ps. The other units lose up to 5 ps there, which the default margin covers, and the outputs of ovf_mf_ram are repaired against a larger uncertainty (section Constraints). At 70 ps the repair after clock tree synthesis of ovf_dd_plan needs more buffers than the default allowance. On ovf_state_mem a repair to 70 ps with the default allowance reached that allowance with 2,118 endpoints still under the margin, and the unit repairs to 50 ps with the full allowance. Both are listed in ``OVF_HOLD_BUFFER_UNITS``.

The fakeram Liberty gives every macro input a hold time of 50 ps at both corners, and that figure is kept. The flow calls ``repair_timing`` without a buffer limit of its own, so hold repair stops once it has inserted buffers for 20% of the instances. On ovf_dma the data pins of the ten record RAMs need more than that, and so do ovf_dd_plan and ovf_state_mem with their larger hold margins. For the units in ``OVF_HOLD_BUFFER_UNITS`` (ovf_dma, ovf_dd_plan, ovf_state_mem and ovf_mf_ram) the configuration therefore sets ``OVF_MAX_BUFFER_PERCENT`` to 100, and ``syn/repair_buffers.tcl``, sourced through the flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hooks, passes it to every timing repair of those two steps as ``-max_buffer_percent``. The same script applies ``OVF_OUTPUT_HOLD_UNCERTAINTY`` during those repairs. Every unit without either setting gets the flow's own repair.

Synthesis
=========

Unit synthesis
--------------

Each unit is synthesized flat at the chip size with ``make synth SYNTH_HIERARCHICAL=0 TOP=<unit> FILELIST=<its file list>`` and timed before placement at the slow corner on data pins only. The table below gives the results, with the macros included in the area. The RTL column states whether the run was on the present RTL of the unit, and the SDC column whether it had the port drive and load.

================  =======  ===========  ======  ===========  ======================================  ================
Unit              Cells    Area (um^2)  Macros  Worst slack  RTL                                     SDC
                                                (ps)
================  =======  ===========  ======  ===========  ======================================  ================
ovf_ingest        9,785    4,049        8       409          present                                 without drive
                                                                                                     and load
ovf_norm_stats    23,624   16,652       4       94           present                                 without drive
                                                                                                     and load
ovf_norm_requant  10,519   4,100        8       281          present                                 without drive
                                                                                                     and load
ovf_rfi           41,846   71,423       25      222          present                                 without drive
                                                                                                     and load
ovf_decimator     20,995   9,670        2       277          present                                 without drive
                                                                                                     and load
ovf_dd_engine     92,181   140,934      96      118          present                                 present
ovf_state_mem     331,805  10,990,266   3,264   46           present                                 without drive
                                                                                                     and load
ovf_mf            332,401  570,758      408     122.59       present                                 present
ovf_peak          9,684    34,942       10      425          present                                 present
ovf_cluster       79,397   13,163       0       346.9        present                                 present
ovf_trigger       432      64           0       887          present                                 without drive
                                                                                                     and load
ovf_dma           8,123    1,875        10      374          present                                 without drive
                                                                                                     and load
ovf_regs          9,274    1,288        0       563          older, before an access without a       without drive
                                                             setup phase got its second wait state   and load
================  =======  ===========  ======  ===========  ======================================  ================

The worst paths are the following. ovf_mf's runs from the job input ``eng_tr_res`` into a stream's age count (122.59 ps over 20 cells), and the state memory's on the input path from ``eng_sm_wr_addr`` to ``sm_rd_stall``, which starts at the engine's registered head row (46 ps). In ovf_dd_engine the unit's worst path (118 ps over 22 cells, minimum period 1,463.58 ps) runs from the state memory's read data into a lane's write-back value. With the hierarchy kept (``make synth TOP=ovf_dd_engine FILELIST=rtl/engine/engine.f``) the engine alone has 10.14 ps, on a path from the level FIFO's bank write index through its drop decision into the plan-error count. The clusterer's runs from the merge stage's registered link hits (``u_merge.mg_hit``) to its estimate floor (``u_merge.se_floor``), with 346.9 ps of slack over 27 cells and a minimum period of 1,320.10 ps, and no select or strobe decoded from its state drives the slots. ovf_ingest's runs from the epoch input into the emitter's time multiplier (409 ps), ovf_norm_stats's from the epoch input into the seeding count, and ovf_rfi's through a stage inside its reciprocal square root.

ovf_mf picks its best width on the ten numerator-by-factor products and multiplies only the winner by the reciprocal sigma, which leaves 78 multiplier slices at the test size. ovf_peak holds the previous step's S/N of every stream and trial in two RAMs (10 macros at the chip size), and its window holds 25 trials for the run of 12 trials on each side. The other wide operators of the datapath were reviewed for area (section Wide operators).

Whole chip
----------

The whole chip is synthesized at the chip size with the hierarchy kept (``make synth``) and timed at the slow corner on data pins. The hierarchy is kept because the block is built and laid out unit by unit, and its units keep their boundaries in the chip. The flat run (``make synth SYNTH_HIERARCHICAL=0``) misses timing and is given for information (README, section Known issues). The table below gives both runs on the present RTL.

========================  ===================================  ===================================
Figure                    ``make synth``                       ``make synth SYNTH_HIERARCHICAL=0``
========================  ===================================  ===================================
cells                     996,692 with 3,835 macros            982,580 with 3,835 macros
macro bits                279,293,440                          279,293,440
area                      11,866,100.6 um^2                    11,861,574.6 um^2
worst slack               +113.38 ps, no failing endpoint      -207.27 ps
total negative slack      0                                    -175,292.81 ps
minimum period            1,553.62 ps                          1,874.27 ps
worst path                in ``u_dd_engine/u_level_fifo``      in ``u_dd_engine.u_level_fifo``
                          from ``avail[0]`` to ``total[12]``,  from ``bf_rd_idx[0]`` to the
                          29 cells                             address of ``g_bank[7]``'s macro,
                                                               30 cells
run time                  1 h 36 min on a shared machine,      55 min from a clean checkout on
                          peak 6.51 GB                         8 cores, peak 6.1 GB
========================  ===================================  ===================================

The worst path with the hierarchy kept runs from the level FIFO's prefetch count (``avail``) through the issue stage's pop decision into the FIFO's entry count (``total``). The level FIFO keeps its prefetch count in a register of its own, equal to the difference of its prefetch pointers, because the issue stage's pop decision reads the count and writes the pointers in the same cycle, and a count formed from the pointers put the pointer subtraction into that loop.

The flat run's worst path lies inside the level FIFO of ovf_dd_engine. The same RTL meets timing in the engine's own flat synthesis (118 ps of slack) and in the chip with the hierarchy kept, so the miss comes from mapping the whole chip as one netlist, where the path takes 30 cells. Why the flat mapping builds this path with that depth has not been established.

The flat run's worst path runs from the level FIFO's bank read index (``bf_rd_idx``) into the address pins of bank 7's fakeram7_256x32 macro. It lies inside ovf_dd_engine, whose own flat synthesis meets with 118 ps (section Unit synthesis).

Macro memory
------------

At the chip size the block holds 279.3 Mbit in 3,835 fakeram macros (``make synth``), of which the state memory's 3,264 are fakeram7_2048x39. The state memory uses 36% of its macro bits, because its 14-bit words sit in fakeram7_2048x39 macros, the only deep macro of the nine ASAP7 fakeram7 macros. The 64-word and 256-word macros that waste fewer bits would need 103,680 or 25,920 instances instead of 3,264, each with its halo. Packing two words into one row would make every write a read-modify-write, because the macros have no write mask. A 2048x14 macro at the platform's 0.042 um^2 per bit would take 1,204 um^2 instead of 3,354 um^2, saving 7.0 of the 11.0 mm^2 of state-memory macros (64%). The fakeram Liberty files give every macro the same 128.9 uW of leakage whatever its size, so the model puts the state memory at 420.7 mW in either case. A real array, whose leakage follows its bit count, would save the same 64%.

Layout
======

``make pnr-<unit>`` lays out one unit at its size of section Layout sizes, and ``make pnr-sub-<unit>`` the modules of a split unit.

``make pnr`` lays out every unit and module through ``scripts/run_pnr.py``, several at a time. Each has a router thread count (``PNR_CORES_<unit>``) and a memory allowance (``PNR_MEMORY_<unit>``), which is the peak of its measured run (the notes below and section Router memory) plus about 10%, rounded up to 0.5 GB. The largest allowance starts first, and a layout starts once its allowance and threads fit in what the running layouts leave of ``PNR_MEMORY`` and ``PNR_THREADS`` (the machine's memory less 1.5 GB, and every core). A layout above either budget runs alone, so ovf_cluster (25 GB) has a 24 GiB machine to itself. Every layout runs even after another fails, and ``make pnr`` fails if any flow fails or any unit fails its sign-off checks (section Sign-off checks). A unit's flow folders are cleared before its layout whenever the hash of its parameter set, configuration, SDC, flow scripts, sources and includes differs from the stamp of its last layout, or no stamp exists, so the first ``make pnr`` in a work area lays out every unit and module. The whole ``make pnr`` has not been run as one command. Replaying the wall times of the runs below through the same start order gives an estimate of about 11.8 h on 8 cores and 24 GiB, of which ovf_cluster runs alone for about 3.5 h.

Every layout below but those of ovf_state_mem, ovf_mf_ram and ovf_mf_snr was made before the present hold repair settings of ovf_state_mem and ovf_mf_ram (section Flow settings) and before the present sign-off checks, and none of them has been laid out again since. Those repair settings leave the flow of every other unit as it was. The table below gives the best layout of each unit and module, with the slack in ps at 1,667 ps and the cell count after layout. Every layout was made with the present SDC and checked for slew and capacitance, and none has a violation.

======================  ==========  ===========  ==============  ================  ================  ===  =======  ======================
Unit                    Size        Cells        Cell area       WC setup / hold   BC setup / hold   DRC  SDC      State
                                                 (um^2)
======================  ==========  ===========  ==============  ================  ================  ===  =======  ======================
ovf_trigger             test        790          86              718.2 / 25.5      932.5 / 38.3      0    present  clean
ovf_regs                test        11,419       1,433           412.5 / 40.4      757.5 / 27.3      0    present  clean
ovf_norm_requant        test        16,018       2,337           235.9 / 47.7      517.8 / 32.0      0    present  clean
ovf_norm_stats          test        23,427       3,984           13.6 / 54.5       354.5 / 20.6      0    present  clean
ovf_peak                test        10,738       5,014 with 10   139.8 / 63.0      404.6 / 16.8      0    present  clean
                                                 macros
ovf_dma                 test        10,861       2,239           264.1 / 45.5      690.3 / 17.2      0    present  clean
ovf_ingest              test        28,979       4,319           225.0 / 70.8      433.8 / 25.5      0    present  clean
ovf_decimator           layout      21,827       3,848 with 2    94.2 / 57.8       647.2 / 13.0      0    present  clean
                                                 macros
ovf_state_mem           layout      13,054       28,893 with 8   379.2 / 26.2      675.9 / -6.4      0    present  miss (BC hold)
                                                 macros
ovf_rfi                 test        47,214       10,119 with 10  58.0 / 53.0       355.6 / 0.01      0    present  clean
                                                 macros
ovf_cluster             layout      67,022       9,909           10.75 / 73.78     719.95 / 19.14    0    present  clean
ovf_dd_seq              layout      3,600        470             21.9 / 23.1       336.1 / 26.3      0    present  clean
ovf_dd_lane             layout      2,479        393             358.3 / 21.9      746.6 / 19.8      0    present  clean
ovf_dd_jobbuf           layout      11,821       1,879           256.4 / 49.8      703.4 / 36.7      0    present  clean
ovf_dd_plan             layout      4,066        6,023 with 16   199.9 / 134.3     407.6 / 28.7      0    present  clean
                                                 macros
ovf_dd_trial_out        layout      20,979       2,827           244.6 / 78.5      533.5 / 40.3      0    present  clean
ovf_dd_bank_fifo        layout      17,565       2,414           38.9 / 55.6       354.9 / 36.5      0    present  clean
ovf_dd_issue            layout      23,195       2,748           22.0 / 51.1       325.1 / 27.2      0    present  clean
ovf_mf_stats            layout      14,524       2,203           20.6 / 49.9       588.5 / 18.4      0    present  clean
ovf_mf_box              layout      2,796        412             274.9 / 29.9      702.6 / 21.6      0    present  clean
ovf_mf_snr              layout      28,101       3,980           86.8 / 50.8       600.4 / 19.6      0    present  clean
ovf_mf_ram              layout      22,170       11,916 with 24  435.3 / 56.6      618.1 / -33.8     0    present  miss (BC hold)
                                                 macros
ovf_mf_tables           N_DM 512    8,664        16,521 with 44  449.0 / 60.5      672.9 / 14.3      0    present  clean
                                                 macros
======================  ==========  ===========  ==============  ================  ================  ===  =======  ======================

The row of ovf_mf_snr was laid out from the RTL before its amplitude output. The notes below give the run of each row. The runs shared the machine with other layouts, syntheses and simulations, so their wall times are longer than on an idle machine. Each peak is that of the run's largest process.

================  ==============================================================================================
Unit              Run
================  ==============================================================================================
ovf_trigger       4.9 min in all, 0.92 GB at one thread
ovf_regs          46.2 min in all, 3.46 GB at one thread
ovf_norm_requant  53.6 min in all, run as the flow to global routing and then ``make pnr-ovf_norm_requant``,
                  detailed routing 41.7 min and 5.30 GB at one thread
ovf_norm_stats    worst WC path from the input port ``ing_epoch`` into the seeding count, and 44.7 ps on the
                  port-to-port path from ``ing_epoch`` to ``ing_ready``. 31.2 min in all, detailed routing
                  23.0 min and 8.70 GB at two threads
ovf_peak          ten macro clock gates resized to ICGx4 by the flow, 1,111 hold buffers after clock tree
                  synthesis. 75.5 min in all, detailed routing 54.8 min and 5.70 GB at two threads
ovf_dma           full hold-buffer allowance, 2,247 hold buffers after layout. 37.4 min in all, run as the flow
                  to global routing and then ``make pnr-ovf_dma``, detailed routing 29.7 min and 3.50 GB at one
                  thread
ovf_ingest        4 router threads. Detailed routing 34.8 min, 43.8 min in all, 11.07 GB
ovf_decimator     1,381 hold buffers after clock tree synthesis. Global routing on two threads, then detailed
                  routing 26.5 min on three threads, 7.47 GB
ovf_state_mem     two beams and 8 macros on a compact core, port latency 265 ps, 272 hold buffers after clock
                  tree synthesis and 135 after global routing. Routed with no DRC, slew or capacitance
                  violation, and every port path and setup met at both corners, but 13 write-data pins of the
                  macros (``wd_in``) miss hold at BC by up to 6.4 ps (TNS -18.0 ps). 2 h 13 min in all, detailed
                  routing 1 h 50 min and 8.09 GB at two threads
ovf_rfi           whole unit at a port latency of 300 ps. Its output rfi_valid keeps 0.01 ps of BC hold slack
                  (flop out_valid at 187 ps on the BC tree against 300 ps latency and a 40 ps minimum output
                  delay). Global routing 16 min at four threads, detailed routing 47.2 min at three threads with
                  a peak of 15.04 GB
ovf_cluster       whole unit. 7,030 hold buffers after clock tree synthesis, WC setup 3.55 ps after global
                  routing and 10.75 ps routed. Detailed routing 2 h 24 min at four threads (a first pass with
                  19,109 violations and four optimization iterations) with a peak of 22.72 GB, for part of
                  which the machine held nothing else
ovf_dd_seq        16.0 min, 1.54 GB at one thread
ovf_dd_lane       four instances, laid out once. 14.8 min, 1.32 GB at one thread
ovf_dd_jobbuf     detailed routing 48.5 min and 4.33 GB at one thread
ovf_dd_plan       port latency 240 ps, hold margin 70 ps and the full hold-buffer allowance, 842 hold buffers
                  after clock tree synthesis and 439 after global routing. 28.7 min, 4.25 GB at two threads
ovf_dd_trial_out  detailed routing 51.3 min and 6.77 GB at two threads
ovf_dd_bank_fifo  detailed routing 37.1 min and 5.78 GB at two threads
ovf_dd_issue      LVT cells beside RVT. 43.6 min in all, 7.45 GB at two threads
ovf_mf_stats      detailed routing 42.4 min and 4.54 GB at one thread
ovf_mf_box        11.1 min, 1.33 GB at one thread
ovf_mf_snr        LVT cells beside RVT, 2,409 LVT cells after layout, worst WC path from the input port
                  ``sn_factors`` into width 6's first multiplier stage. 43.0 min in all, detailed routing
                  25.7 min and 8.46 GB at two threads
ovf_mf_ram        port latency 340 ps, 3,101 hold buffers after clock tree synthesis and 1,622 after global
                  routing. Routed with no DRC, slew or capacitance violation and met setup at both corners, but
                  334 outputs miss hold at BC by up to 33.8 ps (TNS -6,409 ps). 3 h 3 min in all, detailed
                  routing 2 h 22 min and 11.07 GB at two threads
ovf_mf_tables     port latency 240 ps. 21.8 min in all, detailed routing 16.0 min at four threads, 11.4 GB. At
                  380 ps the same layout missed hold at BC by 41.4 ps on its outputs
================  ==============================================================================================

Each module of a split unit, and each glue block, is timed against the SDC's port delays, so the paths between modules inside a unit, and between units, are not timed at layout.

Router memory
=============

The detailed router holds most of the memory of a layout, and its peak grows with the cells of the unit and with the thread count. It was measured on ovf_regs (9,263 cells after synthesis, 12,070 instances when routed) by running detailed routing alone, from one global-routing result, at each thread count. The table below gives the peak after the router's first and second passes. The four-thread run was stopped during its second pass to free memory for other jobs, so its second figure is the peak up to that point. The machine was shared at a load of 18 to 28, so the wall times are of runs short of CPU.

=======  ======================  ======================  ==============  ================
Threads  Peak after first pass   Peak after second pass  Per cell        First pass (wall)
=======  ======================  ======================  ==============  ================
1        3,261 MB                3,551 MB                0.38 MB         26 min
2        3,516 MB                3,846 MB                0.42 MB         28 min
4        3,996 MB                4,344 MB (stopped)      0.47 MB         25 min
8        4,872 MB                5,472 MB                0.59 MB         18 min
=======  ======================  ======================  ==============  ================

The per-cell figure divides the highest peak by the cells after synthesis. Each thread past the first adds about 0.3 GB on this unit. The figure holds on larger modules: ovf_mf_stats (13,696 cells) peaked at 4,860 MB on one thread (0.35 MB per cell), ovf_dd_jobbuf (12,238 cells) at 4,475 MB (0.37 MB per cell) and ovf_dd_trial_out (21,042 cells) at 6,528 MB (0.31 MB per cell). On small modules a fixed part dominates, so ovf_dd_seq (3,092 cells) peaked at 1,959 MB on two threads (0.63 MB per cell). Macros add to it, so ovf_dd_plan (1,968 cells and 16 macros on a core of 14,592 um^2) peaked at 4,536 MB on two threads. ovf_rfi (45,236 cells) and ovf_cluster (48,805 cells at its layout size) were therefore estimated at about 17 and 19 GB, and their detailed routing peaked at 16.3 and 19.4 GB on four threads. ovf_cluster held 17.4 GB at the end of its first pass (0.40 MB per cell at its peak), so the extra threads cost little beside the workers held for write-back. Both units run the router on four threads (``PNR_CORES_<unit>`` in the Makefile), and each needs the machine nearly to itself. They are laid out whole rather than as sub-blocks, because their own top modules hold much of their logic (section Sub-blocks).

The router's memory also follows the core area, because it works in tiles. Its first pass cuts the core into workers of 7 by 7 gcells (about 4 um square on ASAP7) and runs them in four checkerboard groups, in batches of up to 1,024 workers. A batch is written back only once every worker in it has finished, and each finished worker stays in memory until then. A batch therefore holds about a quarter of the design's routing, or 1,024 workers where a group holds more, and a core that macros fill still pays for every empty tile. ``detailed_route -verbose 2`` prints the box of every worker, which ties the growth to the tiles. On ovf_state_mem the router grew by about 2.3 to 4.0 MB for each finished worker over the macro row and the band of cells above it, and by about 12 MB on average for the workers between 10% and 20% of the two-beam layout's first pass, which cover its channel of cells.

The state memory shows this at two parameter sets. With four beams and 16 fakeram7_2048x39 macros on a core of 102,754 um^2 (6,670 workers), its global routing had no overflow, each of its 1,472 macro pins had an access point, no routing blockage was added over the macros (their own obstructions cover M1 to M4), and no net had unusual guides. The longest guides (183 um) carry read data along the 2 um strip below the row. Its router ran out at 10.3 GB on one thread and 8.2 GB on two, growing in the same way from the start of the first pass. The layout size of two beams and a write buffer of four entries (``PNR_PARAMS_ovf_state_mem``) keeps the macro type, both lanes, the four banks and every stage, with 8 macros on a core of 68% utilization and aspect ratio 0.9. The table below compares the two sets on one router thread under a 5 GB address-space limit. The four-beam figures come from detailed routing run alone from the global-routing result, the two-beam figures from ``make pnr-ovf_state_mem``.

=============================  ==================  ==================
Figure                         Four beams          Two beams
=============================  ==================  ==================
macros                         16                  8
cells after global routing     19,761              13,555
core area                      102,754 um^2        42,275 um^2
workers in each pass           6,670               2,800
memory after track assignment  0.95 GB             0.94 GB
memory at 10% of first pass    3.71 GB             1.57 GB
memory at 20% of first pass    not reached         4.95 GB
limit reached                  at 15% (worker      at about 21%
                               1,024)
=============================  ==================  ==================

Both layouts are clean at both corners through global routing. The router of the two-beam layout needs more than 5 GB on one thread, which is in line with 0.38 MB per cell, and on two threads it routes the unit at a peak of 8.09 GB (section Layout).

ovf_decimator (21,845 cells after global routing, 2 macros, core 9,053 um^2, about 625 workers) needs more than 6 GB on one thread (over 0.28 MB per cell). Under a 6 GB address-space limit its first pass held 1.95 GB at 10%, 4.14 GB at 20%, 5.01 GB at 30% and 40%, and 5.58 GB at 60% and 70% with 1,706 violations, and it ran out at about 75%. Its memory grew fastest over the first group (the first quarter of the workers) and slowly after it, as the batches that follow reuse most of it. On two threads it routed at a peak of 7.4 GB.

The matched filter's macro modules show the same. ovf_mf_tables (5,765 cells after synthesis, 44 macros, 11,159 instances after global routing) held 937 MB after track assignment. In the first pass of detailed routing it then grew by about 1.5 GB a minute, to 7.3 GB at 30% and 8.2 GB at 50% on two threads (353 violations), and on one thread it ran out of a 7.5 GB address-space limit after 20% (peak 7.14 GB). A run on two threads reached 90% of the first pass with 1,062 violations at 8.75 GB (peak 9.36 GB) and was stopped to free memory. A run without the router's maze log grew at the same rate. ovf_mf_ram (16,621 cells, 24 macros, 23,833 instances after global routing, core 28,404 um^2) held 1,183 MB after track assignment and 3,519 MB at 10% of the first pass, and ran out of a 7 GB address-space limit soon after on one thread (peak 6,656 MB). Both modules route on more threads, ovf_mf_tables at a peak of 11.4 GB on four and ovf_mf_ram at 11.07 GB on two (section Layout).

Sub-blocks
==========

ovf_dd_engine and ovf_mf are past the router's memory on this machine at every parameter set that the RTL accepts. They are laid out as the modules of their own hierarchy instead, each module alone with the unit's file list, layout parameters, configuration and SDC. ``make pnr-sub-<unit>`` lays out the modules of one unit in the same way as ``make pnr``, which lays out the modules in place of the unit. A module instantiated more than once (the four engine lanes) is laid out once. Each module runs the router on two threads, or on one where two threads needed more memory than the machine had beside its other jobs (``PNR_CORES_<module>`` in the Makefile).

The modules are listed below with their cells after synthesis at the unit's layout parameters (``make pnr-synth-<module>``). The count of ovf_dd_issue was measured on older RTL, before the hold of LAG-0 ring reads. The unit's own top module holds about 9% of the cells of ovf_dd_engine and about 10% of those of ovf_mf, from the modules' syntheses.

=============  =================================  =========  ======  ======  =======
Unit           Module                             Instances  Cells   Macros  Threads
=============  =================================  =========  ======  ======  =======
ovf_dd_engine  ovf_dd_jobbuf                      1          12,238  0       1
               ovf_dd_plan                        1          1,968   16      2
               ovf_dd_seq                         1          3,092   0       2
               ovf_dd_issue                       1          19,527  0       2
               ovf_dd_lane                        4          2,254   0       2
               ovf_dd_bank_fifo (the level FIFO)  1          17,931  0       2
               ovf_dd_trial_out                   1          21,042  0       1
ovf_mf         ovf_mf_ram                         1          16,621  24      2
               ovf_mf_tables                      1          5,765   44      1
               ovf_mf_box                         1          2,325   0       2
               ovf_mf_stats                       1          13,696  0       1
               ovf_mf_snr                         1          26,269  0       2
               ovf_mf_glue                        1          15,639  0       2
ovf_dd_engine  ovf_dd_engine_glue                 1          11,311  0       2
ovf_top        ovf_top_glue (test size)           1          22,593  0       2
=============  =================================  =========  ======  ======  =======

ovf_mf_tables is laid out at N_DM = 512 (``PNR_PARAMS_ovf_mf_tables``) and its row is of that size. Its seed and factor tables hold 32 and 16 bits by N_DM words, so at the unit's N_DM = 32 they fall under the wrapper's 4,096-bit limit and are built as flop arrays, and the module has 70,304 cells. N_DM = 512 is the smallest size at which every table is a macro (fakeram7_256x32, as at the chip size).

Every module's ports are timed with the port delays of the SDC, as a unit's are.

The logic of each split unit's own top module (its job and row FIFOs, clock gates and glue registers) is laid out as a block of its own, ovf_dd_engine_glue and ovf_mf_glue, at the unit's layout parameters. The logic of ovf_top around its units (the reset synchronizer and the round time queue, which holds 4,096 bits in flops) is laid out in the same way as ovf_top_glue at the test size, with the floorplan settings of the units whose memories are flop arrays (section Flow settings). The flow synthesizes the unit in a separate variant with the cut modules as black boxes (``OVF_GLUE_CUT_<unit>``), and ``scripts/cut_glue.py`` removes their instances. Every net between a removed instance and the kept logic becomes a port of the block, so those paths are timed with the port delays of the SDC, as the modules' own ports are. Nets that join only unit ports and removed instances, constant pins and unconnected pins get no port. A module output that drove a unit output directly gets an input port and one buffer to that output (127 bits of ovf_dd_engine and 304 of ovf_top). A clock from a kept clock gate into a removed module would get no port, because the module's layout builds its clock tree from its own clk port, but every removed module is clocked from clk. The script stops on a net with two drivers, an unknown cell or a change in the flop count, and each glue block keeps every flop of its top module (2,042, 3,758 and 4,119). The glue blocks are listed in the table above with their cells after the cut (``make pnr-synth-<block>``). ``make pnr`` lays them out with the modules, and ``make pnr-sub-<unit>`` with the modules of their unit.

ovf_rfi and ovf_cluster are laid out whole, because a split along their hierarchy would leave much of their logic outside layout. The table below compares the synthesis of each unit with those of the modules it could be split into, at the unit's layout parameters, on older RTL (ovf_rfi before its RAM stages, ovf_cluster before its view copies and link reach). For ovf_rfi these modules are ovf_rfi_sk and ovf_rfi_spec, which sit in ovf_rfi_front, and for ovf_cluster the two instances of ovf_cluster_slots, ovf_cluster_order, ovf_cluster_merge and ovf_cluster_emit. The scan pick in ovf_cluster (an ovf_oldest) holds no flop and is counted with the top module.

===========  ======  ================  =============  ==============  ==============
Unit         Cells   Cells in modules  Cells outside  Flops outside   Macros outside
===========  ======  ================  =============  ==============  ==============
ovf_rfi      45,236  24,960            20,276 (45%)   3,953 of 5,879  9 of 10
ovf_cluster  48,805  34,910            13,895 (28%)   1,735 of 8,131  0 of 0
===========  ======  ================  =============  ==============  ==============

The part of ovf_rfi outside its modules contains the sample buffer (9 macros), the flag RAMs, the descriptor and output FIFOs and the mask RAMs of ovf_rfi_front. That of ovf_cluster contains the point FIFO, the slot selection and the close scan.

Wide operators
==============

Every multiplier, reciprocal, adder tree and wide compare of the datapath units was reviewed for area that a common factor, a monotone transform, a shared operand or a narrower width would save while every value of the interface specification (section Processing) stays the same bit for bit. The matched filter already uses the common factor of its widths. It picks the best width on the ten products num_w x F_w and applies the reciprocal sigma, which is positive and common to the widths of a trial, once to the winner (microarchitecture document, section Matched filter). None of the other findings is built.

The table below gives each operator with its width and its count at the chip size, the cells that the change would save and whether it keeps the specified arithmetic exactly. The savings are estimates. For the reciprocal square root, the squarers, the clip limits, the region check, the numerators and the adder tree, the present and the proposed form were each synthesized alone with registered inputs and outputs, with the flow's Yosys and ABC mapping onto the ASAP7 slow-corner cells at 1,667 ps, and the saving is the difference. For the spectrum statistics, the zero-DM mean and the round order only the present operators were synthesized, and the cells of the replacement are estimated. The bounds were checked exhaustively with the specification's arithmetic, over every normalized M for the reciprocal square root, over every 24-bit variance for the sigma of the normalizer, and over every 32-bit variance that the relative error of the reciprocal (3.5 x 10^-4) lets reach the bound for the sigma of the spectrum clip and of the matched filter.

=================  ==================================  ==================  =======  ======  =====  ==============================================================
Unit               Operator                            Bits                Count    Saving  Exact  Finding
=================  ==================================  ==================  =======  ======  =====  ==============================================================
ovf_rsqrt          M x y0^2 and y0 x t                 16x30, 16x16        3        1,270   yes    t lies within 497 of 2^14, so a table of i x 2^10 x y0^2 less
                                                                                                   2^44 for each index i leaves the ten low bits of M times y0^2
                                                                                                   (10x30) and y0 times the signed 10-bit t less 2^14 (16x10)
ovf_norm_stats     D x y (z)                           17x16               1                       the clamp to 12 bits needs every product bit above the shift
ovf_norm_stats     v x y (sigma)                       24x16               1                       the low bits of v carry into sigma
ovf_norm_stats     CLIP x sigma and limit              29x8                1        620     yes    sigma is below 2^16 for every 24-bit variance, so a 16x8
                                                                                                   product and a 20-bit limit compare
ovf_norm_stats     D' x D'                             17x17               1        870     yes    square of the 16-bit magnitude, each symmetric partial product
                                                                                                   taken once
ovf_norm_requant   S x RECIP[n] (m0)                   22x17               1        1,800   yes    runs once per spectrum, but the mean is ready four cycles
                                                                                                   after the spectrum ends, just before its first sample needs
                                                                                                   it, so a serial multiplier would hold back every spectrum by
                                                                                                   about 17 cycles or need a third bank
ovf_norm_requant   (z - m0) x G                        15x16               1                       a threshold form needs thresholds divided by G at every epoch
ovf_rfi_front      channel clip compare                12                  1                       already narrow
ovf_rfi_spec       rsqrt, V x y, THR x sigma, D' x D'  32x16, 8x27, 25x25  1        9,000   yes    each runs once per spectrum, so one 16x16 multiplier and a
                                                                                                   sequencer can take them in turn between channel 16 and the
                                                                                                   next spectrum (48 cycles at the test size), and sigma below
                                                                                                   2^24 makes THR x sigma 8x24
ovf_rfi_sk         x^2 and S1^2                        8x8, 12x12          1        480     yes    squarers with each symmetric partial product taken once
ovf_rfi_sk         SK x S1^2, n x S2, bound compares   16x24, 5x20, 40     2, 1, 2                 S1^2 is already shared, the bounds are configuration values,
                                                                                                   and synthesis drops the twelve zero bits of n x S2 x 4096
ovf_decimator      A_r x G_r, rounding, clamp          5 to 8              4                       G_r is the constant 181 or 128, which reduces to shifts and
                                                                                                   adds
ovf_dd_lane        FDMT add                            14                  4                       the specified width
ovf_dd_lane        ring address adds                   21                  16                      STREAM_WORDS is not a power of two, so the resolution offset
                                                                                                   needs its add
ovf_dd_lane        ring region check                   21                  8        1,200   yes    depends on the plan entry alone, so it can be formed once when
                                                                                                   the entry is written and kept in the entry's zero bits 63 and
                                                                                                   62
ovf_mf_box         box-sum adder tree                  19                  35                      synthesis already narrows the sign-extended levels, and a tree
                                                                                                   graded from 15 to 19 bits gave no fewer cells
ovf_mf_stats       V x y (sigma)                       32x16               1                       the low bits of V carry into sigma
ovf_mf_stats       CLIP x sigma                        21x8                1        40      yes    sigma is below 2^20 for every 32-bit variance
ovf_mf_stats       D' x D'                             23x23               1        1,140   yes    square of the registered magnitude, each symmetric partial
                                                                                                   product taken once
ovf_mf_snr         num_w x F_w                         27x16               10       1,000   yes    num_w is below w x 2^22, so the ten widths need numerators of
                                                                                                   22 to 27 bits
ovf_mf_snr         P_b x y (S/N)                       43x16               1                       applied once per trial
ovf_mf_snr         best-width compares                 43                  10                      the products can differ in every bit
ovf_peak           maximum, run and time compares      16                  27                      the run floor moves with the centre trial
ovf_cluster_merge  link and box-start margins          24, 16              40, 8                   each compares a slot with the point
ovf_cluster_merge  pairwise peak-round order           24                  28       4,000   note   point rounds never decrease, so order bits written with each
                                                                                                   peak could replace the 28 subtractions, but they add state
                                                                                                   that every merge must copy and differ from the subtraction
                                                                                                   where two peaks of a beam lie 2^23 or more rounds apart
=================  ==================================  ==================  =======  ======  =====  ==============================================================

The exact changes that add no state (the reciprocal square root, the squarers, the narrower clip limits, the region check and the numerators) save about 9,200 cells, of which 2,760 are in ovf_norm_stats (12% of the unit), 1,750 in ovf_rfi (4.5%), 1,200 in ovf_dd_engine (1.4%) and 3,450 in ovf_mf (1%). One shared multiplier for the spectrum statistics would save about 9,000 cells more in ovf_rfi, nearly a quarter of the unit, at the cost of a sequencer and its verification. The serial zero-DM mean and the order bits of the clusterer change the latency or the state of their unit for a few percent of its cells and are not recommended.

Sign-off checks
===============

After the layouts ``make pnr`` checks every unit and module and prints one table of all of them (``scripts/check_pnr.py --summary``). A unit passes only when all of the following hold:

- every net is routed and the design reports itself routed;
- the detailed router leaves no DRC violation;
- worst setup and hold slack and their total negative slack are not below zero at WC and at BC;
- ``check_setup`` reports no unconstrained endpoint, missing clock, loop or multiple clock;
- no pin exceeds its library's maximum slew or capacitance at any corner (the violators are listed in ``6_ovf_drv.rpt``);
- the input paths at both corners are launched by ``clk_io`` carrying its source latency after clock tree synthesis;
- the final SDC (``6_final.sdc``) sets no uncertainty between two clocks (``set_clock_uncertainty`` with ``-from``, ``-to`` or their rise and fall forms), because hold repair on ovf_mf_ram raises the uncertainty from ``clk`` to ``clk_io`` while it runs (section Constraints), and sign-off must time with the constraint file's values alone.

The summary reads a report that the flow writes at the end of each run, together with the router's metrics and the final SDC. A missing report, file or value, a line that it does not know, a key given twice in the report, or a DRC count that is not a non-negative integer fails the unit. A unit whose flow stops is also failed by name, because its older reports could otherwise be read.

Power
=====

``make power`` measures power from the switching activity of the top-level test. The full-rate pulse scenario (test_pulses_full_rate: four beams, five resolutions, random DMA backpressure) runs in Verilator with a SAIF dump from time zero to the end of its first 1,620,000 cycles (2.70 ms, about 700 rounds), so that the first pulses reach the trigger and the DMA. The simulation ends with the dump, so the test itself is cut off and its verdict is not used. The test feeds one channel sample every nine cycles, which is the chip's own rate per clock cycle (4 x 1,024 x 16,384 samples a second at 600 MHz).

Every unit of ``POWER_UNITS`` (by default the 13 units) reads its own instance of the dump (for example ``ovf_top/u_dd_engine``), and ``report_power`` runs at the slow corner. A unit with a clean layout in ``POWER_PNR_HOME`` is measured on that layout with its routed parasitics and propagated clocks. Any other unit is measured on its netlist synthesized at the test size (``make power-synth-<unit>``, into ``POWER_SYN_HOME``), which ``make power`` synthesizes where it is missing. A netlist is measured before placement, with pin loads only, no wires and an ideal clock without a tree, so its switching power is low and it has no clock tree power. The summary marks every row as layout or netlist.

Synthesis flattens each unit, so ``read_saif`` finds only its ports. Register outputs are therefore annotated from the dump by flop instance name, macro outputs from the read data of their wrapper, and nets that keep an RTL name at their driver. ``report_power`` propagates activity to the rest. The RAM wrappers are simulated with the macro mapping used in synthesis (``OVF_SRAM_MACROS``), so their names match. The top-level glue outside the units (the reset synchronizer and the round-time queue) is not counted.

A module laid out alone, as a sub-block of a split unit, reads each of its instances inside its unit (for example ``ovf_top/u_dd_engine/g_lane[2]/u_lane``), listed in ``POWER_INSTANCES_<module>``, and every instance gets a report of its own. A layout at a reduced size holds fewer flops and macros than its instance in the test-size dump, or more where a parameter grew (ovf_decimator at N_CHAN = 128), and only the part that both have takes its activity from the dump. The summary therefore gives for every row the share of drivers, flops and macro outputs annotated from the dump, and the macros' share of the row's power.

Results
-------

The table below gives the power of every unit at the slow corner (``make power``), from the dump of test_pulses_full_rate from 0 to 2,700.5 us (``make power-activity``, 473 s of simulation and 14.8 min with the build, largest process 0.76 GB). The dump and the netlists were made on older RTL, before the idle close of ovf_ingest, the hold of LAG-0 ring reads in ovf_dd_issue and the link reach of ovf_cluster. ovf_peak is measured on its clean old-SDC layout at the test size, with routed parasitics and its clock tree (``make power-ovf_peak`` with ``POWER_PNR_HOME`` at that layout). Every other row comes from the unit's netlist synthesized at the test size (``make power-synth-<unit>``), before placement, with pin loads only and an ideal clock, so its switching power is low and it has no clock tree power. Those rows were measured on another run of the same dump, whose macro clock edges equal this one's. The drivers column gives the share of cell outputs and input ports that take their activity from the dump, the rest being propagated by report_power, and the flops column the share of flops annotated.

==========================  =======  ========  =========  =======  =======  =======  =============  =============
Unit                        Source   Internal  Switching  Leakage  Total    Macros'  Drivers        Flops
                                     (mW)      (mW)       (mW)     (mW)     share    from the dump  from the dump
==========================  =======  ========  =========  =======  =======  =======  =============  =============
ovf_ingest                  netlist  3.041     0.009      0.064    3.115    0%       22%            100%
ovf_norm_stats              netlist  2.345     0.215      0.309    2.869    21.6%    14%            100%
ovf_norm_requant            netlist  1.484     0.040      0.039    1.562    0%       17%            100%
ovf_rfi                     netlist  3.783     0.046      1.391    5.220    31.8%    15%            100%
ovf_decimator               netlist  5.827     0.251      0.130    6.208    0%       20%            100%
ovf_dd_engine               netlist  36.740    4.864      4.593    46.197   30.6%    19%            100%
ovf_state_mem               netlist  13.239    1.232      8.422    22.893   62.5%    13%            100%
ovf_mf                      netlist  55.043    2.337      19.550   76.929   30.8%    25%            98%
ovf_peak                    layout   2.502     0.340      1.305    4.147    65.0%    23%            100%
ovf_cluster                 netlist  2.130     0.021      0.176    2.328    0%       22%            100%
ovf_trigger                 netlist  0.060     0.000      0.001    0.061    0%       57%            100%
ovf_dma                     netlist  0.878     0.000      1.310    2.188    58.9%    27%            100%
ovf_regs                    netlist  0.938     0.000      0.018    0.957    0%       25%            100%
the block at the test size           128.010   9.355      37.308   174.674  33.5%
==========================  =======  ========  =========  =======  =======  =======  =============  =============

In the dump's window only four records reach the DMA, and none passes its record RAM, so the DMA's power is that of a nearly idle host ring. The glue of ``ovf_top`` outside the units is not counted. The layouts of ovf_decimator and of the split units' modules were not measured.

ovf_peak (test size) and ovf_cluster (layout size, two beams, RTL before the link reach) were also measured on their clean old-SDC layouts, on which ovf_peak's ten macro clock gates are resized to ICGx4, and on the netlists of the same syntheses with the same dump (``make power-<unit>`` with ``POWER_PNR_HOME``, and then ``POWER_SYN_HOME``, set to the layout's work folder). The table below gives the groups of ``report_power`` at WC in mW. ovf_cluster's rows are not in the table above, which is at the test size.

==============  ===============  ==============  ==================  =================
Group           ovf_peak         ovf_peak        ovf_cluster         ovf_cluster
                netlist          layout          netlist             layout
==============  ===============  ==============  ==================  =================
Sequential      0.684            0.667           1.899               1.844
Combinational   0.129            0.157           0.089               0.113
Clock           0.008            0.627           0.014               2.245
Macro           2.696            2.696           0                   0
Total           3.516            4.147           2.002               4.202
==============  ===============  ==============  ==================  =================

The layouts give the cells 1.77 times (ovf_peak) and 2.10 times (ovf_cluster) the power of their netlists, and the clock tree, which a netlist does not have, makes up nearly all of the difference. The clusterer's ratio lies above the factor of two that the chip estimate applies to netlist rows. Its tree drives 8,243 flops. The ten ICGx4 gates of ovf_peak draw 8 uW together. The macros' power is the same on both, because a macro's clock edges follow its annotated enable and not the tree.

Macro clocks
------------

The fakeram Liberty models charge 1.345 pJ on every edge of the macro clock, whatever the chip enable, which is 1.61 mW a macro clocked every cycle at 1,667 ps. Every macro therefore takes its clock through an ``ovf_clock_gate`` inside ``ovf_sram_macro``, enabled by the macro's own chip enable, which is low while its wrapper sleeps. A macro sees a clock edge only in the cycles of its own accesses, and its ports see the same values as with a free clock (microarchitecture document, section State-memory interface, which describes the RAM wrapper). ``report_power`` derives each gated clock's activity at its clock gate from the clock and the annotated enable.

``scripts/power.py macros`` counts the edges of every gated macro clock in the dump. The table below gives them per unit at the test size, where a free clock would give each macro one edge per cycle.

==============  ======  ===============  =========
Unit            Macros  Edges per cycle  Per macro
==============  ======  ===============  =========
ovf_norm_stats  2       0.222            0.111
ovf_rfi         10      0.222            0.022
ovf_dd_engine   32      6.211            0.194
ovf_state_mem   64      3.724            0.058
ovf_mf          144     3.161            0.022
ovf_peak        10      0.857            0.086
ovf_dma         10      0                0
all             272     14.398           0.053
==============  ======  ===============  =========

The block's 272 macros see 14.4 clock edges per cycle, 5.3% of the edges of a free clock. In the dump's window only four records reach the DMA, and they pass through the head flops of its record FIFO without touching its RAM.

The chip size was not simulated, so its macro clock power is estimated from the macro counts of ``make synth`` (3,835 macros) and the access rates of the dump. Because the test runs at the chip's sample rate per cycle, each RAM wrapper is taken to make as many accesses per cycle at the chip size as at the test size. Each state memory word fits one fakeram7_2048x39 macro at both sizes, so an access clocks one macro, and the state memory keeps the 3.72 edges per cycle of the dump. The other units' edges are scaled by their ratio of chip to test macros, which counts a deeper RAM as clocking more macros per access and so gives an upper bound. ovf_ingest, ovf_norm_requant and ovf_decimator hold no macro at the test size, so each of their wrappers is charged its access rate in the dump times all its macros at the chip size, again an upper bound. The table below gives the result.

================  ======  ===============  ====================  ===================
Unit              Macros  Edges per cycle  Clock power, gated    Clock power, free
================  ======  ===============  ====================  ===================
ovf_ingest        8       0.22             0.36 mW               12.9 mW
ovf_norm_stats    4       0.44             0.72 mW               6.5 mW
ovf_norm_requant  8       0.89             1.43 mW               12.9 mW
ovf_rfi           25      0.56             0.90 mW               40.3 mW
ovf_decimator     2       0.22             0.36 mW               3.2 mW
ovf_dd_engine     96      18.63            30.07 mW              154.9 mW
ovf_state_mem     3,264   3.72             6.01 mW               5,267.0 mW
ovf_mf            408     8.96             14.45 mW              658.4 mW
ovf_peak          10      0.86             1.38 mW               16.1 mW
ovf_dma           10      0                0                     16.1 mW
all               3,835   34.5             55.7 mW               6,188.5 mW
================  ======  ===============  ====================  ===================

If the state memory's edges were also scaled by its macro count, as for the other units, it would take 190 edges per cycle (306 mW), which is the bound for a state memory whose accesses at the chip size clocked a proportionally larger share of its macros.

The whole block at the chip size is estimated in the same way, because it has been neither laid out nor simulated. The cells' power of each unit at the test size (the row's total less its macros) is scaled by its ratio of chip to test cells from the two syntheses. A row from a netlist is also doubled, because layouts of ovf_peak, ovf_dma and ovf_trigger on older RTL gave 1.4 to 2.0 times the power that their netlists give here for their cells, with wires and a clock tree. A row from a clean layout already holds both and is not doubled. Every macro adds its Liberty leakage of 128.9 uW and the clock power of the table above, and the other pins of the macros are left out. This gives about 214 mW in cells, 494 mW of macro leakage and 56 mW of macro clocks, 764 mW in all, against about 6.9 W with free macro clocks. The cells' share follows the cell counts rather than any simulated activity at the chip size, so it is a coarse figure, and it is the macro leakage (65%) that dominates once the clocks are gated.

Gate-level test
===============

``make gls`` synthesizes ``ovf_top`` at the test size and runs a cocotb test of its own (``dv/gls/test_gls.py``) on the netlist in Icarus Verilog, with the platform's cell models and the macro models in ``dv/gls/fakeram7_models.v``. The top-level testbench cannot run on the netlist, because its monitor of the matched filter's output is bound into ``ovf_top`` and reads buses that synthesis splits into single-bit nets.

The netlist keeps its hierarchy, so the synthesis report gives the cells of every module. Icarus needs about 11 kB of elaboration memory for every instance of the platform's cell models, which puts the test-size netlist near 10 GB. ``scripts/gls_netlist.py`` therefore simulates each combinational cell output as a user-defined primitive holding that cell's four-state table, and places the primitives of every flop and latch directly in the netlist with 1 ps from clock to output, so that gated clocks and the macro models do not race their data in a zero-delay simulation. Nets with more than 32 loads get buffer trees. Each cell's pins are read after its instance name, because a clock gate keeps the name of its flattened hierarchy (``\u_gate.u_icg``), which reads like a pin. The rewrite stops on a pin that the cell does not have. Before every run a bench compares these primitives with the platform's models, X values included, and the run stops on any mismatch.

Every flop and macro starts from X. The test holds reset for eight cycles and checks, four cycles after its release, that every control output is known: ``trig_valid``, ``irq``, ``pready``, ``pslverr``, ``s_axis_tready``, ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_bready``. A four-state simulator then checks them on every further cycle. The test reads the identification and reset values, takes PSLVERR on a read-only and an unmapped address, sets up a host ring of 16 records, loads the 31-sample plan and commits the deployed configuration at x1 with MF_SETTLE at 0, so that the streams are live from round 65. It then sends 116 rounds of noise on all four beams, one round every 1,200 cycles, and drains for four rounds. After the first four rounds CNT_SPECTRA must count every spectrum and CNT_DISABLED none. The test drives the stream from the falling edge, because the top-level bench's source, which drives just after the rising edge, loses beats of back-to-back packets in Icarus.

Beam 0 carries one pulse of delay 20 samples, width 2 and S/N 20, which ends at round 75.5. The reference model takes the same commit and packets. It triggers the pulse at round 91 (trial 82, width 2, S/N 18.2) and closes its record at round 111. Every one of its 67 points joins that pulse's cluster. The test compares the following with the model:

- every complete trial block at ``eng_tr_*``, the top-level testbench's observation point between the engine and the matched filter, which must be warm exactly where the model's is and then equal to it;
- every cycle of ``trig_valid`` with its beam, resolution, trial, width, S/N and time;
- every record written over AXI, in sequence order and at the model's ring address;
- CNT_SPECTRA, CNT_STALL, CNT_JOBS, CNT_POINTS, CNT_CLUSTERS, CNT_EARLY_CLOSE, CNT_TRIGGERS, CNT_RECORDS, CNT_DROPPED, CNT_PLAN_ERR and DMA_WR_IDX at the end.

Synthesis keeps the engine and the matched filter as modules, and the flow splits every bus inside ``ovf_top`` into single-bit nets named after its bits (``eng_tr_beam[0]``). The test reads the trial bus from those nets on the netlist and from the buses on the RTL. A net that is missing fails the test, at its end, so that a long run still compares the triggers, records and counters. ``OVF_GLS_ROUNDS`` shortens the run for a trial. A shortened run compares what it reaches but does not judge the pulse.

``make gls-rtl`` runs the same test in Verilator on the RTL at the test size, with the bound checkers, so that it can be debugged without a netlist. Its build takes about 5 minutes on the shared machine.

``make gls-sim`` runs the same test on a netlist that has already been synthesized (``GLS_NETLIST``). Icarus runs about one cycle per second on the test-size netlist on a loaded machine, too slow for the whole test. With ``GLS_ARGS=--verilator`` Icarus therefore stops after the check at reset, and Verilator runs the whole test from random initial state on a two-state form of the same netlist with the macro models. In that form each combinational cell output is a continuous assignment of the cell's gate network and each flop or latch table a process on a register of its own, and a bench compares them with the platform's models on 0 and 1 before the run. Flops have no delay, because Verilator evaluates gated clocks before it updates any flop. Verilator is two-state, so the check of unknown control outputs holds trivially there, and the X check at reset stays with Icarus.

Verilator needs about 6 kB for every statement of the two-state netlist, which puts the test-size top near 7 GB in one run, and it slows down quadratically in the cell instances of a module, so the two-state netlist holds no cell instance. ``scripts/run_gls.py`` writes every module of the netlist to a file of its own, named after its hierarchical name, and Verilates each module of more than 100,000 statements, its submodules included, alone into a library (``--lib-create``), two at a time once the libraries below it are built. Each run holds only the module, its smaller submodules and the wrappers of its library submodules. The top is built last against the wrappers and linked with the libraries. A library whose sources, options and tool versions are unchanged since the last run is kept, and a cell-model bench that passed is not run again on the same files. Lines of more than 20,000 characters are broken after their commas, because Verilator refuses a line of more than 40,000 preprocessor tokens. The C++ is compiled at ``-O0``, which took 81 s of CPU on ovf_dma (8,113 cells) against 371 s at the default ``-Os``. The whole test then simulates 176 cycles per second, and a faster compile was not tried.

Results
-------

The gate-level test passes on the test-size netlist of the present RTL. The netlist keeps the hierarchy and has 1,031,175 cells with 272 macros, and its synthesis took 43 min on the shared machine (peak 3.67 GB). Started from X in Icarus, every control output was known from the first cycle of reset. The whole test then passed in Verilator on the two-state form of the same netlist, with register reads and errors, 2,250 plan writes, the commit and 116 rounds of spectra at 1,200 cycles a round. The 336 warm trial blocks at the engine's output, the trigger (beam 0, x1, trial 82, width 2) and its record equal the model's, and 11 counters equal the model's (CNT_JOBS 116, CNT_POINTS 67, CNT_PLAN_ERR 0). ``make gls-sim GLS_ARGS=--verilator`` took about an hour for the whole target on the shared machine, with its libraries built anew, and its largest Verilator build peaked at 1.64 GB. The table below gives the runs of the whole test.

=====================================  ========  ===============  ==========  ==================================================================================
Target                                 Design    Cycles           Simulation  Result
=====================================  ========  ===============  ==========  ==================================================================================
``make gls-rtl``                       RTL       150,074          13 s        passed on the RTL before the amplitude order: 336 warm trial blocks, 1 trigger,
                                                                                1 record and the counters equal
``make gls-sim GLS_ARGS=--verilator``  netlist   about 150,000    1,934 s     passed: the same comparisons, with the trigger at cycle 119,023
                                                 (250,177 ns)
=====================================  ========  ===============  ==========  ==================================================================================
