==================================
Ovalle-FRB implementation
==================================

.. sectnum::

The block is laid out unit by unit with the stock OpenROAD flow on ASAP7, because the whole block is past the flow's practical size. Units under 40,000 cells are laid out at the test size (N_CHAN = 64, N_DM = 128, STREAM_WORDS = 6,144), larger units at a reduced size of their own parameters (``PNR_PARAMS_<unit>`` in the Makefile), because detailed routing needs about 0.4 MB per cell (section Router memory). Every unit is run from the same configuration (``syn/config.mk``) and the same SDC (``syn/constraint.sdc``) with its own file list. The chip size is synthesized and timed, but not laid out.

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

The driving cell and the load are set in the SDC, because the flow adds them only to the constraints of its own synthesis mapping. Without them every input would be timed with an ideal edge and every output with no load.

The ports of a unit face flops of a neighbouring unit, and those flops sit behind a clock tree like this unit's own. The port delays are therefore given against a virtual clock ``clk_io`` of the same period, whose source latency stands for that tree. Source latency is used because network latency on a virtual clock is dropped once the flow propagates the clocks after clock tree synthesis. The trees of the units reach their flops between about 40 and 130 ps at the slow corner, and 60 ps lies between the fast-corner and slow-corner insertion delay of a small unit. ``OVF_IO_LATENCY`` moves the value for a unit whose tree differs much from it. ovf_state_mem uses 600 ps, because clock tree synthesis balances its flops against the clock pins of its macro row. Its tree reaches the sinks 668 to 847 ps from the port at the slow corner and 462 to 614 ps at the fast corner, and at 60 ps its inputs needed chains of hold buffers (4,171 in all). One value must serve both corners, and 600 ps lies below the slow-corner span and near the top of the fast-corner one. The port checks were repeated after clock tree synthesis with the latency moved from 450 to 700 ps, and port slack follows the latency one for one. A neighbouring flop anywhere on the slow-corner span leaves the inputs at least 55 ps of setup slack and the outputs at least 82 ps of hold slack. At the fast corner, a neighbouring flop on this tree's earliest sink would leave the inputs about 2 ps short of hold, so that case is not covered by the sign-off figures.

ovf_mf_ram, ovf_mf_tables and ovf_dd_plan use 380 ps (``OVF_GATED_MACRO_UNITS`` in the configuration). Their macros are clocked through the macro clock gates, and clock tree synthesis balances the flops against the gated macro branches by delaying the whole flop tree at its root. The table below gives the latencies of their flops after clock tree synthesis and before hold repair. At 60 ps the inputs of ovf_mf_ram and ovf_mf_tables missed hold by up to 354 and 459 ps, and hold repair stopped at its buffer limit. A neighbouring unit on a tree like this one sees the same delay, and 380 ps lies below every slow-corner span and above every fast-corner span.

=============  ===================  ===================
Module         Flops, slow corner   Flops, fast corner
=============  ===================  ===================
ovf_mf_ram     460 to 521 ps        285 to 333 ps
ovf_mf_tables  484 to 583 ps        291 to 369 ps
ovf_dd_plan    387 to 454 ps        232 to 285 ps
=============  ===================  ===================

ovf_rfi also clocks its ten macros through the gates, but clock tree synthesis does not delay its flop tree to them, and its routed layout reaches the sinks 149 to 337 ps from the port at the slow corner and 149 to 215 ps at the fast corner. At 60 ps its output ``nst_ready`` missed setup by 104 ps after clock tree synthesis, and hold repair took 3,624 buffers. At 380 ps the layout routed with no DRC violation and met setup at both corners, but its outputs missed hold at the fast corner by up to 39.7 ps. Re-timed with the same routed parasitics, the layout meets setup and hold at both corners from 260 to 300 ps, so the unit now uses 300 ps, which has not yet been run through the flow.

Three timing exceptions are stated, each with its reason in the SDC:

- ``rst_n`` of ``ovf_top`` is a false path, because it only reaches the reset synchronizer. A unit laid out alone gets ``rst_n`` from that synchronizer's last flop, so there it keeps its port delays, and recovery and removal are timed.
- ``test_en`` is held at 0 by case analysis, because it forces the clock gates open only while the scan clock is slow. The block is therefore timed in functional mode, and the gates' SE pins are constants rather than unconstrained endpoints.
- Before placement, resets are not buffered, so ``make synth`` times data pins only.

The synchronized reset drives asynchronous reset pins only. Each unit that must refuse input during reset gates its ready outputs with a registered out-of-reset flag of its own (microarchitecture document, section Reset) rather than with the reset net. No path from the reset therefore ends at a data pin, and the data-pins-only timing of ``make synth`` leaves out just the recovery and removal checks, which the unit layouts time.

Flow settings
=============

The flow runs with the settings below. Everything not listed keeps the platform's default.

========================  =============================================================
Setting                   Value
========================  =============================================================
synthesis front end       slang, ``SYNTH_ARGS = -noabc``, flattened
corners                   WC (slow) for the flow, WC and BC for sign-off
macros                    fakeram7 macros in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``
core utilization          40%
placement density         0.55
macro halo                2 um by 2 um
hold repair margin        20 ps (``HOLD_SLACK_MARGIN``), 70 ps on ovf_dd_plan
hold buffer allowance     100% of the instance count on ovf_dma and ovf_dd_plan, 20% elsewhere
state memory core         68% utilization, aspect ratio 0.9 (height to width)
state memory macros       one row placed by hand (``syn/state_mem_macros.tcl``)
flop-memory units         30% utilization, placement density 0.45, one site of padding
                          on each side of every cell (ovf_ingest, ovf_norm_stats)
threshold voltages        RVT, with LVT added on ovf_dd_issue and ovf_mf_snr
                          (``OVF_LVT_UNITS``)
macro clock gates         ICGx4 before clock tree synthesis (``syn/macro_clock_gates.tcl``)
========================  =============================================================

At its layout size the state memory holds 8 fakeram7_2048x39 macros, which are 166.6 um high. Its core of about 216 um by 194 um (42,275 um^2) takes them in one row on its bottom edge and leaves a band of about 22 um for the cells above them (section Router memory). Banks 0 and 1 sit left of a channel of cells in the middle and banks 2 and 3 right of it, with the right group against the right edge of the core. Every macro stands upright or mirrored left to right, so that its clock, enable and address pins, which sit at the top of its pin edge, face the cells. At the earlier size of 16 macros, the macro placer had turned 12 of the 16 upside down to bring the read data pins up, which left their clock pins 165 um from the nearest cell row. A leaf buffer then drove four macros through those wires, with 909 ps of slew at the fast corner, and hold at 575 address pins failed by up to 255 ps. Hold repair stopped after 89 buffers with 231 ps still missing. Placed by hand, the row needed 451 hold buffers after clock tree synthesis and no setup repair.

The clock gate wrapper instantiates ICGx1, the smallest gate, because clock tree synthesis buffers the fan-out of a gate that clocks flops. A gate in front of a macro drives the macro's clock pin alone (25 fF), and clock tree synthesis adds no buffer after it. In the layout of ovf_dd_plan nine such nets reached 514 ps of slew at WC against the library's limit of 320 ps. Before clock tree synthesis the flow therefore resizes every ICGx1 whose gated clock reaches macro pins only to ICGx4, which stays within the limit up to 92 fF, and the detailed placement after clock tree synthesis legalizes the wider cells. The netlist of synthesis and the gate-level test keep ICGx1, which has the same function.

ovf_dd_issue is laid out with the LVT cells of the platform beside the RVT cells. Laid out alone, the module holds a combinational path from ``lf_total`` to ``lf_pop``, and the SDC charges it with both port delays, which leaves 617 ps for its logic. In the engine this path runs from register to register through the level FIFO. With RVT cells only, the repair at floorplan met the path by 0.4 ps on wire-load estimates, the port buffers inserted at placement then left it 39 ps short, and the repairs after clock tree synthesis and global routing found no move on its chain of OR gates. The routed layout missed by 25.3 ps. A setup margin of 60 ps for the repairs left the path at -31.0 ps after clock tree synthesis, and timing-driven placement is already the flow's default. With LVT cells available the routed layout meets at both corners. On the present RTL, which holds a LAG-0 ring read behind the in-flight writes of its ring, and with the port drive and load, it has 23,195 cells and 22.0 ps of WC setup slack (``make pnr-ovf_dd_issue``). The LVT cells add leakage to this module only.

ovf_mf_snr is laid out with LVT cells beside RVT for the same reason. It takes the factors of the ten widths at its ports and feeds them straight into the first partial-product stage of each width's product multiplier, so the 500 ps input delay and about 1.2 ns of multiplier logic share one cycle. In the matched filter the factors come from the registered read data of ovf_mf_tables through one copy multiplexer. With RVT cells only, the routed layout missed WC setup by 19.7 ps (TNS -33.7 ps) at two endpoints of width 7, both from ``sn_factors``, with 0 DRC violations and every register-to-register path met (53.5 ps).

ovf_dd_plan repairs hold with a margin of 70 ps. At the margin of 20 ps its layout routed with no DRC violation and met setup at both corners, but 163 of its outputs (``fetch_data``, ``hdr_level_end``, ``hdr_warmup`` and ``hdr_loaded``) missed hold at BC by up to 26.1 ps, after the repair following global routing had left them 20.2 ps above zero. The outputs therefore lost about 45 ps between global and detailed routing, where earlier layouts lost up to 5 ps, which the default margin of 20 ps covers. At 70 ps the repair after clock tree synthesis needs more buffers than the default allowance, so the module is also listed in ``OVF_HOLD_BUFFER_UNITS``.

The fakeram Liberty gives every macro input a hold time of 50 ps at both corners, and that figure is kept. The flow calls ``repair_timing`` without a buffer limit of its own, so hold repair stops once it has inserted buffers for 20% of the instances. On ovf_dma the data pins of the ten record RAMs need more than that, and so does ovf_dd_plan with its larger hold margin. For the units in ``OVF_HOLD_BUFFER_UNITS`` the configuration therefore sets ``OVF_MAX_BUFFER_PERCENT``, and ``syn/repair_buffers.tcl``, sourced through the flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hooks, passes it to every timing repair of those two steps as ``-max_buffer_percent``.

Router memory
=============

The detailed router holds most of the memory of a layout, and its peak grows with the cells of the unit and with the thread count. It was measured on ovf_regs (9,263 cells after synthesis, 12,070 instances when routed) by running detailed routing alone, from one global-routing result, at each thread count. The table below gives the peak after the router's first and second passes. On ovf_trigger, routed to the end, the whole run peaked in its second pass. The machine was shared at a load of 18 to 28, so the wall times are of runs short of CPU.

=======  ======================  ======================  ==============  ================
Threads  Peak after first pass   Peak after second pass  Per cell        First pass (wall)
=======  ======================  ======================  ==============  ================
1        3,261 MB                3,551 MB                0.38 MB         26 min
2        3,516 MB                3,846 MB                0.42 MB         28 min
4        3,996 MB                4,344 MB (stopped)      0.47 MB         25 min
8        4,872 MB                5,472 MB                0.59 MB         18 min
=======  ======================  ======================  ==============  ================

The per-cell figure divides the highest peak by the cells after synthesis. Each thread past the first adds about 0.3 GB on this unit. The figure held on a larger module, ovf_mf_stats (13,696 cells), whose whole layout peaked at 4,860 MB on one thread (0.35 MB per cell), on ovf_dd_jobbuf (12,238 cells, 4,475 MB on one thread, 0.37 MB per cell) and on ovf_dd_trial_out (21,042 cells, 6,528 MB on one thread, 0.31 MB per cell). On small modules a fixed part dominates, so ovf_dd_seq (3,092 cells) peaked at 1,959 MB on two threads (0.63 MB per cell). Macros add to it, so ovf_dd_plan (1,968 cells and 16 macros on a core of 14,592 um^2) peaked at 4,536 MB on two threads. The four-thread run was stopped during its second pass to free memory for other jobs, so its second figure is the peak up to that point. ovf_rfi (45,236 cells) and ovf_cluster (48,805 cells at its layout size) were therefore estimated at about 17 and 19 GB. ovf_cluster's detailed routing peaked at 19.4 GB on four threads (0.40 MB per cell), 17.4 GB at the end of its first pass, so the extra threads cost little beside the workers held for write-back. Both units run the router on four threads (``PNR_CORES_<unit>`` in the Makefile), and each needs the machine nearly to itself. They are laid out whole rather than as sub-blocks, because their own top modules hold much of their logic (section Sub-blocks).

The router's memory also follows the core area, because it works in tiles. Its first pass cuts the core into workers of 7 by 7 gcells (about 4 um square on ASAP7) and runs them in four checkerboard groups, in batches of up to 1,024 workers. A batch is written back only once every worker in it has finished, and each finished worker stays in memory until then. A batch therefore holds about a quarter of the design's routing, or 1,024 workers where a group holds more, and a core that macros fill still pays for every empty tile. ``detailed_route -verbose 2`` prints the box of every worker, which ties the growth to the tiles. On ovf_state_mem the router grew by about 2.3 to 4.0 MB for each finished worker over the macro row and the band of cells above it, and by about 12 MB on average for the workers between 10% and 20% of the two-beam layout's first pass, which cover its channel of cells.

ovf_state_mem showed this at its earlier layout size, with four beams and 16 fakeram7_2048x39 macros on a core of 102,754 um^2 (6,670 workers). Its global routing had no overflow, each of its 1,472 macro pins had an access point, no routing blockage was added over the macros (their own obstructions cover M1 to M4), and no net had unusual guides. The longest guides (183 um) carry read data along the 2 um strip below the row. The earlier runs, which ran out at 10.3 GB (one thread) and 8.2 GB (two threads), grew in the same way from the start of the first pass.

The unit is now laid out with two beams and a write buffer of four entries (``PNR_PARAMS_ovf_state_mem``), which keeps the macro type, both lanes, the four banks and every stage. Its 8 macros sit on a core of 68% utilization and aspect ratio 0.9. The table below compares the two layout sizes on one router thread under a 5 GB address-space limit. The four-beam figures come from detailed routing run alone from the global-routing result, the two-beam figures from ``make pnr-ovf_state_mem``.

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

Both layouts are clean at both corners through global routing. The router of the two-beam layout still needs more than 5 GB on one thread, which is in line with 0.38 MB per cell, so the unit has not been routed.

ovf_decimator on this release's RTL (21,845 cells after global routing, 2 macros, core 9,053 um^2, about 625 workers) was clean at both corners through global routing and ran its router on one thread under a 6 GB address-space limit (``make pnr-ovf_decimator``). The first pass held 1.95 GB at 10%, 4.14 GB at 20%, 5.01 GB at 30% and 40%, and 5.58 GB at 60% and 70% with 1,706 violations, and it ran out of the limit at about 75%. Its memory grew fastest over the first group (the first quarter of the workers) and slowly after it, as the batches that follow reuse most of it. The unit therefore needs more than 6 GB on one thread (over 0.28 MB per cell) and has not been routed on this RTL.

The matched filter's macro modules show the same. ovf_mf_tables (5,765 cells after synthesis, 44 macros, 11,159 instances after global routing) held 937 MB after track assignment. In the first pass of detailed routing it then grew by about 1.5 GB a minute, to 7.3 GB at 30% and 8.2 GB at 50% on two threads (353 violations), and on one thread it ran out of a 7.5 GB address-space limit after 20% (peak 7.14 GB). A third run on two threads reached 90% of the first pass with 1,062 violations at 8.75 GB (peak 9.36 GB) and was stopped to free memory. A run without the router's maze log grew at the same rate. ovf_mf_ram (16,621 cells, 24 macros, 23,833 instances after global routing, core 28,404 um^2) held 1,183 MB after track assignment and 3,519 MB at 10% of the first pass, and ran out of a 7 GB address-space limit soon after on one thread (peak 6,656 MB). Neither module has been routed.

Sub-blocks
==========

ovf_dd_engine and ovf_mf are past the router's memory on this machine at every parameter set that the RTL accepts. They are laid out as the modules of their own hierarchy instead, each module alone with the unit's file list, layout parameters, configuration and SDC. ``make pnr-sub-<unit>`` lays out the modules of one unit, and ``make pnr`` lays out the modules in place of the unit. A module instantiated more than once (the four engine lanes) is laid out once. Each module runs the router on two threads, or on one where two threads needed more memory than the machine had beside its other jobs (``PNR_CORES_<module>`` in the Makefile).

The modules are listed below with their cells after synthesis at the unit's layout parameters (``make pnr-synth-<module>``).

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
ovf_mf         ovf_mf_ram                         1          16,621  24      1
               ovf_mf_tables                      1          5,765   44      1
               ovf_mf_box                         1          2,325   0       2
               ovf_mf_stats                       1          13,696  0       1
               ovf_mf_snr                         1          26,269  0       2
=============  =================================  =========  ======  ======  =======

ovf_mf_tables is laid out at N_DM = 512 (``PNR_PARAMS_ovf_mf_tables``) and its row is of that size. Its seed and factor tables hold 32 and 16 bits by N_DM words, so at the unit's N_DM = 32 they fall under the wrapper's 4,096-bit limit and are built as flop arrays, and the module has 70,304 cells. N_DM = 512 is the smallest size at which every table is a macro (fakeram7_256x32, as at the chip size).

Every module's ports are timed with the port delays of the SDC, as a unit's are. The logic of the unit's own top module between these modules (its job and row FIFOs and glue registers) is not laid out.

ovf_rfi and ovf_cluster are laid out whole, because a split along their hierarchy would leave much of their logic outside layout. The table below compares the synthesis of each unit with those of the modules it could be split into, at the unit's layout parameters. For ovf_rfi these are ovf_rfi_sk and ovf_rfi_spec, which sit in ovf_rfi_front, and for ovf_cluster the two instances of ovf_cluster_slots, ovf_cluster_order, ovf_cluster_merge and ovf_cluster_emit. The scan pick in ovf_cluster (an ovf_oldest) holds no flop and is counted with the top module.

===========  ======  ================  =============  ==============  ==============
Unit         Cells   Cells in modules  Cells outside  Flops outside   Macros outside
===========  ======  ================  =============  ==============  ==============
ovf_rfi      45,236  24,960            20,276 (45%)   3,953 of 5,879  9 of 10
ovf_cluster  48,805  34,910            13,895 (28%)   1,735 of 8,131  0 of 0
===========  ======  ================  =============  ==============  ==============

The part of ovf_rfi outside its modules contains the sample buffer (9 macros), the flag RAMs, the descriptor and output FIFOs and the mask RAMs of ovf_rfi_front. That of ovf_cluster contains the point FIFO, the slot selection and the close scan.

Wide operators
==============

Every multiplier, reciprocal, adder tree and wide compare of the datapath units was reviewed for area that a common factor, a monotone transform, a shared operand or a narrower width would save while every value of the interface specification (section Processing) stays the same bit for bit. The matched filter already uses the common factor of its widths. It picks the best width on the ten products num_w x F_w and applies the reciprocal sigma, which is positive and common to the widths of a trial, once to the winner (microarchitecture document, section Matched filter). None of the other findings is built in this release.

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
ovf_cluster_merge  link and box-start margins          24                  32                      each compares a slot with the point
ovf_cluster_merge  pairwise peak-round order           24                  28       4,000   note   point rounds never decrease, so order bits written with each
                                                                                                   peak could replace the 28 subtractions, but they add state
                                                                                                   that every merge must copy and differ from the subtraction
                                                                                                   where two peaks of a beam lie 2^23 or more rounds apart
=================  ==================================  ==================  =======  ======  =====  ==============================================================

The exact changes that add no state (the reciprocal square root, the squarers, the narrower clip limits, the region check and the numerators) save about 9,200 cells, of which 2,760 are in ovf_norm_stats (12% of the unit), 1,750 in ovf_rfi (4.5%), 1,200 in ovf_dd_engine (1.4%) and 3,450 in ovf_mf (1%). One shared multiplier for the spectrum statistics would save about 9,000 cells more in ovf_rfi, nearly a quarter of the unit, at the cost of a sequencer and its verification. The serial zero-DM mean and the order bits of the clusterer change the latency or the state of their unit for a few percent of its cells and are not recommended.

Sign-off checks
===============

``make pnr`` lays out every unit, even after one fails, and then prints one table of all of them. A unit passes only when all of the following hold:

- every net is routed and the design reports itself routed;
- the detailed router leaves no DRC violation;
- worst setup and hold slack and their total negative slack are not below zero at WC and at BC;
- ``check_setup`` reports no unconstrained endpoint, missing clock, loop or multiple clock;
- no pin exceeds its library's maximum slew or capacitance at any corner (the violators are listed in ``6_ovf_drv.rpt``);
- the input paths at both corners are launched by ``clk_io`` carrying its source latency after clock tree synthesis.

The summary reads a report that the flow writes at the end of each run, together with the router's metrics. A missing report or value, or a line that it does not know, fails the unit. A unit whose flow stops is also failed by name, because its older reports could otherwise be read.

Power
=====

``make power`` measures power from the switching activity of the top-level test. The full-rate pulse scenario (test_pulses_full_rate: four beams, five resolutions, random DMA backpressure) runs in Verilator with a SAIF dump from time zero to the end of its first 1,620,000 cycles (2.70 ms, about 700 rounds), so that the first pulses reach the trigger and the DMA. The simulation ends with the dump, so the test itself is cut off and its verdict is not used. The test feeds one channel sample every nine cycles, which is the chip's own rate per clock cycle (4 x 1,024 x 16,384 samples a second at 600 MHz).

Every unit of ``POWER_UNITS`` (by default the 13 units) reads its own instance of the dump (for example ``ovf_top/u_dd_engine``), and ``report_power`` runs at the slow corner. A unit with a clean layout in ``POWER_PNR_HOME`` is measured on that layout with its routed parasitics and propagated clocks. Any other unit is measured on its netlist synthesized at the test size (``make power-synth-<unit>``, into ``POWER_SYN_HOME``), which ``make power`` synthesizes where it is missing. A netlist is measured before placement, with pin loads only, no wires and an ideal clock without a tree, so its switching power is low and it has no clock tree power. The summary marks every row as layout or netlist.

Synthesis flattens each unit, so ``read_saif`` finds only its ports. Register outputs are therefore annotated from the dump by flop instance name, macro outputs from the read data of their wrapper, and nets that keep an RTL name at their driver. ``report_power`` propagates activity to the rest. The RAM wrappers are simulated with the macro mapping used in synthesis (``OVF_SRAM_MACROS``), so their names match. The top-level glue outside the units (the reset synchronizer and the round-time queue) is not counted.

A module laid out alone, as a sub-block of a split unit, reads each of its instances inside its unit (for example ``ovf_top/u_dd_engine/g_lane[2]/u_lane``), listed in ``POWER_INSTANCES_<module>``, and every instance gets a report of its own. A layout at a reduced size holds fewer flops and macros than its instance in the test-size dump, or more where a parameter grew (ovf_decimator at N_CHAN = 128), and only the part that both have takes its activity from the dump. The summary therefore gives for every row the share of drivers, flops and macro outputs annotated from the dump, and the macros' share of the row's power.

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

In the dump's window only four records reach the DMA, and they pass through the head flops of its record FIFO without touching its RAM.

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

The whole block at the chip size is estimated in the same way, because it has been neither laid out nor simulated. The cells' power of each unit at the test size (the row's total less its macros) is scaled by its ratio of chip to test cells from the two syntheses. A row from a netlist is also doubled, because the layouts of ovf_peak, ovf_dma and ovf_trigger in the previous release gave 1.4 to 2.0 times the power that their netlists give here for their cells, with wires and a clock tree. A row from a clean layout already holds both and is not doubled. Every macro adds its Liberty leakage of 128.9 uW and the clock power of the table above, and the other pins of the macros are left out. This gives about 214 mW in cells, 494 mW of macro leakage and 56 mW of macro clocks, 764 mW in all, against about 6.9 W with free macro clocks. The cells' share follows the cell counts rather than any simulated activity at the chip size, so it is a coarse figure, and it is the macro leakage (65%) that dominates once the clocks are gated.

In this release ovf_peak (test size) and ovf_cluster (layout size, two beams) were measured on their clean layouts, on which ovf_peak's ten macro clock gates are resized to ICGx4, and on the netlists of the same syntheses with the same dump (``make power-<unit>`` with ``POWER_PNR_HOME``, and then ``POWER_SYN_HOME``, set to the layout's work folder). The table below gives the groups of ``report_power`` at WC in mW.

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

Verilator needs about 6 kB for every statement of the two-state netlist, which puts the test-size top near 7 GB in one run. With one module instance per cell, as in an earlier form of the netlist, Verilator also slowed down quadratically in the instances of a module and did not finish ovf_dd_engine, so no cell instance is left. ``scripts/run_gls.py`` writes every module of the netlist to a file of its own, named after its hierarchical name, and Verilates each module of more than 100,000 statements, its submodules included, alone into a library (``--lib-create``), two at a time once the libraries below it are built. Each run holds only the module, its smaller submodules and the wrappers of its library submodules. The top is built last against the wrappers and linked with the libraries. A library whose sources, options and tool versions are unchanged since the last run is kept, and a cell-model bench that passed is not run again on the same files. Lines of more than 20,000 characters are broken after their commas, because Verilator refuses a line of more than 40,000 preprocessor tokens. The C++ is compiled at ``-O0``, which took 81 s of CPU on ovf_dma (8,113 cells) against 371 s at the default ``-Os``. The whole test then simulates 176 cycles per second, and a faster compile was not tried.

The table below gives the runs of the whole test. The netlist is that of the test size with the hierarchy kept (1,004,099 cells with 272 macros), and its run took 25.5 minutes for the whole target on the shared machine, with four of its five libraries built again and an X check at reset in Icarus that passed.

=====================================  ========  =======  ==========  ==================================================================================
Target                                 Design    Cycles   Simulation  Result
=====================================  ========  =======  ==========  ==================================================================================
``make gls-rtl``                       RTL       150,074  13 s        passed: 336 warm trial blocks, 1 trigger, 1 record and the counters equal
``make gls-sim GLS_ARGS=--verilator``  netlist   150,074  851 s       passed: the same comparisons, with the trigger and the record in the RTL's cycles
=====================================  ========  =======  ==========  ==================================================================================
