Synthesis, layout and gate-level sign-off
=========================================

The block is synthesized and laid out with the stock OpenROAD flow on the ASAP7 PDK, with a 3.0 ns clock (333.33 MHz) at the slow (WC) and fast (BC) corners. The whole block, every unit and every sub-module are run from the same configuration (syn/config.mk) and the same constraints (syn/constraint.sdc), each in a folder of its own under the build folder. The netlists are then simulated at gate level, through reset in Icarus and in the top-level and unit testbenches on Verilator. The flow is found through FLOW_HOME, and none of these runs is part of CI.

Targets
-------

UNIT names a unit (itc_tx), a sub-module (itc_acq_tree) or the whole block (itc_top, the default). GATE_FROM=pnr takes the routed netlist of ``make pnr`` in place of the synthesized netlist of ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Target
     - Run
     - Fails on
   * - ``make synth``
     - Yosys synthesis through slang and the floorplan stage of the flow, which reports the timing of the netlist before placement
     - an error of the flow
   * - ``make pnr``
     - the whole flow to a routed layout
     - an error of the flow
   * - ``make pnr-report PNR_UNITS="itc_led itc_tx"``
     - each routed layout timed again at both corners with parasitics extracted from the routing and the clock propagated, its signal nets counted, then one results row per unit with the router DRC count, cells and area
     - a missing layout or report, an unparsed line or figure, an unrouted net, a DRC violation or a negative slack
   * - ``make pnr-clock-gate UNIT=itc_acq_stat_gated``
     - a layout with one clock gate: insertion delay of the gated and the ungated registers, and worst setup and hold of the gated registers and of the gate's enable, at both corners. GATE_STAGE=4_cts reads the clock-tree stage with parasitics estimated from the placement
     - a layout without exactly one clock gate, or without gated or ungated registers
   * - ``make gate``
     - the itc_tx netlist (GATE_NETLIST) through reset in Icarus, then the itc_tx unit cases with the netlist in place of the RTL
     - an unknown control output or a failing case
   * - ``make gate-reset``
     - one netlist from an unknown state through reset in Icarus. GATE_INPUTS=unknown leaves the inputs unknown until the reset release
     - an unknown control output
   * - ``make gate-top``
     - the unit's top-level cases of dv/gate/gate_top.py (or GATE_CASES) with the unit replaced by its netlist in every instance, the netlist read from the build folder NETLIST_BUILD (by default BUILD)
     - a failing case

Constraints and layout settings
-------------------------------

The clock clk is constrained to 3,000 ps, with a setup uncertainty of 50 ps and a hold uncertainty of 20 ps. A sub-module with the gated correlator clock as a port (gclk) gets a second clock of the same period. Every port delay is counted from the ideal clock edge at the port. A unit port has an input delay of 900 ps and an output delay of 900 ps for setup, and every port of a unit, a sub-module or the whole block has the hold budget below. led_de and agc_gain_settled are false paths, because they enter through two-flop synchronizers. The ports of a sub-module have their own setup budget (Sub-module port budget below). Every input but the clock is driven by a BUFx2_ASAP7_75t_R, and every output carries 4 fF, about the load that the platform gives synthesis.

The RAM macros are fakeram7_128x64 and fakeregfile_128x64 of the platform. Every layout is placed at 45% core utilization and a placement density of 0.60, except itc_acq_line, which is placed at 35%, because its 5,768 ports need a longer die edge than 45% gives (5,252 pins). itc_dem is laid out with a hold margin of 40 ps (HOLD_SLACK_MARGIN), which covers the fast corner at the write data of its survivor macros, because the flow repairs hold at WC only.

Synthesis
---------

The whole block is mapped module by module, because ABC ran past an hour on the flattened block, and with the flow's area script (ABC_AREA=1), because the speed script fails an internal assertion (Aig_ManDupDfs in aigDup.c) while it maps the module itc_ctl_check in the hierarchical flow. Every unit and sub-module maps with the speed script, which maps itc_ctl flat and hierarchically. ``make synth`` of the whole block of this state took 20 minutes with its floorplan and maps to 677,327 instances in the floorplan (87,129 µm²). Before placement it has +794 ps of setup slack on the data paths (clk path group) at the slow corner, on a path from the code copy of itc_ctl_code_check through its rotation and chip counts. The fast corner was not read. Before the sidelobe check was made serial, the same run mapped 766,870 cells, of which the check took 119,690.

Two figures are not counted. The reset recovery paths (asynchronous path group) have −1,964 ps of slack, because the reset net drives every reset flop from one unbuffered cell before placement. The worst hold, −71 ps at the output led_dump[0], is a flop and an inverter against the port hold budget of 100 ps with an ideal clock, before clock-tree synthesis and hold repair.

The next table gives each unit from ``make synth UNIT=<unit>`` at the slow corner before placement, with the worst setup slack of the clk path group. The figures of itc_ctl, itc_dem, itc_fpd and itc_sfd come from the same synthesis and floorplan steps run by ``make pnr UNIT=<unit>``. The figures in parentheses are earlier states of the design.

.. list-table::
   :header-rows: 1
   :widths: 16 66 18

   * - Unit
     - Cells
     - Worst slack
   * - itc_acq
     - 99,100 (96,621 before the skip flag of the early slip, 132,532 before the correlator's clock gate)
     - +274 ps
   * - itc_trk
     - 73,649 (74,152 before the stepped carrier gain, 79,032 before the shared DLL multiplier and the iterated CORDIC)
     - +247 ps
   * - itc_dem
     - 55,996 (49,841 before the flop enables of the combining pipeline, 54,418 before the add-compare-select was shared over four cycles)
     - +982 ps
   * - itc_fpd
     - 53,838 (48,798 before the first-path offset from the peak, the near sequence taps and the matched upsampling filter, 64,206 before the shared upsampling and threshold multipliers)
     - +627 ps
   * - itc_sfd
     - 49,578 (43,137 before the accumulation carried at the carrier rate, the searchback limit and the shortened run head, 56,570 before its multipliers were shared and its dividers trimmed)
     - +144 ps
   * - itc_cir
     - 42,951 (41,087 before the slip taps p − 2 and p − 1, 39,694 before the owed lanes of tap p − 1 and the start flush)
     - +803 ps
   * - itc_ctl
     - 62,079 (62,218 before the shift and payload rules, 180,590 with the sidelobe check of all lags in parallel, 42,870 before the sidelobe, peak-fraction and delay-lock loop checks)
     - +588 ps (+704 ps before the shift and payload rules)
   * - itc_rxin
     - 21,113 (20,622 before a gain pulse after the end of a receive was cancelled)
     - +702 ps
   * - itc_sts
     - 19,653
     - +997 ps
   * - itc_led
     - 8,884 (8,894 before the hand-off drop at a timebase step, 8,611 before the result waited for the sweep end)
     - +1,093 ps
   * - itc_tx
     - 6,994
     - +689 ps

The sub-modules of itc_acq and itc_trk are synthesized with ``make synth UNIT=<sub-module>`` and their own port budget, and are given at the slow corner before placement. A sub-module takes the file set of its unit, and every parameter keeps the value of its instance. Before placement the clock of a sub-module is ideal while the clock of its port budget already has its full latency, so a path from an input port is pessimistic by up to 200 ps.

.. list-table::
   :header-rows: 1
   :widths: 16 66 18

   * - Sub-module
     - Cells
     - Worst slack
   * - itc_acq_corr
     - 69,314 (itc_acq_line and three itc_acq_tree). Before itc_acq_line was split out, the same logic mapped to 67,556 cells. The elaborated netlists have the same cells of every type, so only the technology mapping differs
     - +181 ps
   * - itc_acq_line
     - 26,579 (delay line, span flags and window flags)
     - +156 ps
   * - itc_acq_tree
     - 15,165 (one of three)
     - +182 ps
   * - itc_acq_stat
     - 15,535 (15,826 with the clock gate as itc_acq_stat_gated)
     - +176 ps (+165 ps)
   * - itc_acq_tl
     - 11,331
     - +304 ps
   * - itc_acq_seq
     - 5,150
     - +176 ps
   * - itc_trk_loops
     - 24,293 (with itc_trk_lags, itc_trk_dll and itc_trk_carrier)
     - +65 ps
   * - itc_trk_carrier
     - 17,167 (with itc_trk_cordic)
     - +18 ps
   * - itc_trk_farrow
     - 14,125 (one of three)
     - +293 ps
   * - itc_trk_delay
     - 4,367
     - +7 ps
   * - itc_trk_dll
     - 3,893
     - +123 ps
   * - itc_trk_lags
     - 2,378
     - +147 ps
   * - itc_trk_cordic
     - 2,326
     - +173 ps
   * - itc_trk_frame
     - 1,785
     - +106 ps

Layouts
-------

Each unit or sub-module is laid out alone with ``make pnr UNIT=<unit>`` and read with ``make pnr-report PNR_UNITS=<unit>``. The slacks are the worst over every path group, reset recovery and removal included. Cells count every standard cell of the layout except the fill cells, so tap cells and inserted buffers are included, and the area includes the RAM macros. Only layouts on the present constraints are given, and their results are in the layout table of the README.

itc_rxin, itc_sts, itc_led and itc_tx are laid out whole and meet every target. itc_rxin and itc_sts were laid out from this state of the design on two cores each, beside two other layouts. The itc_rxin layout of this state gives the same figures as an earlier one whose source tree was not recorded. Hold repair after clock-tree synthesis inserted 230, 529 and 273 hold buffers in itc_rxin, itc_led and itc_tx. The least hold slack at BC is +3 ps at a write data pin of the itc_led RAM macro, and +5 ps at the output tx_pulse_pos[2] of itc_tx.

itc_acq (99,100 cells) is laid out by its sub-modules. The statistic is laid out together with the correlator clock gate, as itc_acq_stat_gated, for the timing of the gated clock. itc_acq_corr (69,314 cells) is over the about 60,000 cells that the 24 GB of the layout machine can route. It contains only itc_acq_line, three itc_acq_tree and the wires that join the tree sums to the stream flags, so it is laid out as those sub-modules. itc_acq_stat_gated, itc_acq_tree, itc_acq_tl and itc_acq_seq meet every target. itc_acq_line has no layout on the present constraints. It missed its target in both attempts on the earlier constraints, because its 5,768 ports do not fit the die edge at 45%, and at 35% the tap outputs, which leave flops of the delay line, are spread along a die edge far from most of the flops, where in the correlator they feed the adjacent trees. Only a layout of itc_acq_corr, or port delays that follow the placement of its trees, would time these outputs as they are used.

itc_trk (74,152 cells) is laid out by its sub-modules. On the present constraints itc_trk_farrow (one per lane), itc_trk_delay, itc_trk_frame and itc_trk_loops (with itc_trk_lags, itc_trk_dll, itc_trk_carrier and itc_trk_cordic) are laid out, and they meet every target. itc_trk_delay and itc_trk_frame were run on one core each beside other layouts, and the least hold slack is +0 ps at BC in itc_trk_frame. itc_trk_loops was laid out from this state on two cores, and its least hold slack at BC is +3 ps.

itc_cir is laid out whole from this state, with its detailed routing on three cores and no other layout beside it, and meets every target. Its detailed routing took seven passes, from 18,413 violations after the first to none. The least hold slack at BC is +5 ps.

itc_sfd, itc_fpd and itc_dem are laid out whole from this state, each routed with no other detailed routing beside it. itc_sfd and itc_fpd meet every target. The detailed routing of itc_sfd took 27 minutes on six cores at a peak of 15.2 GB, and that of itc_fpd 44 minutes on five cores at 16.9 GB, from 17,682 violations after its first pass. The first itc_dem layout, without the hold margin, met every target except the hold at BC, −17.1 ps at the write data of a Viterbi survivor macro (wdata_in[44]), which asks 50 ps, and its detailed routing took 36 minutes on six cores at 17.6 GB. With the hold margin of 40 ps itc_dem meets every target, with +16 ps of hold at BC, and its detailed routing took 30 minutes on five cores at 17.8 GB.

itc_ctl of this state has no layout. Its sidelobe check of all lags in parallel mapped to about 120,000 cells and was made serial (design review, L1). Hold repair at WC must delay every result and status input that goes straight to a flop by the whole insertion delay of the unit's tree less the 100 ps of the port hold budget. The 62,079 cells of this state passed clock-tree synthesis at 45% with 11,168 hold buffers and every cell placed. Global routing at the platform's layer adjustment of 0.25 ended with 546 overflows beside the ports, and at 0.10 (design review, P7) it passed with +185 ps of setup and +0.8 ps of hold at WC. Detailed routing on five cores was stopped after 8 passes and 76 minutes at a peak of 22.5 GB, with 32,411, 8,535, 7,529, 3,073, 2,683, 2,361 and 2,310 violations after the passes that completed, because nothing else could run beside it on the 24 GB machine. A port hold budget that follows the clock latency of each side at WC, or hold repair against the latency of the driving unit's tree, would remove most of these buffers, and neither was tried.

Port hold budget
----------------

Every crossing has one hold figure, 100 ps after the ideal clock edge at the port, at the ports of units, sub-modules and the whole block alike. The driving side gets a minimum output delay of −100 ps, so its layout fails if an output can change before 100 ps, and the receiving side a minimum input delay of 100 ps. The two layouts of a crossing therefore check the same figure, and no part of the hold path lies between them. At an input of the whole block the figure is the hold that the SoC must give (interface specification, Port timing), and at an output the hold that the block gives.

100 ps is about the insertion delay of a unit's tree at the fast corner plus a fast clock-to-q, so an output driven from a flop meets it with little or no hold buffering, and an input that goes straight to a flop needs only a few tens of picoseconds. Both sides charge the hold uncertainty of 20 ps, so a crossing keeps 40 ps for the difference between the clock pins of the two sides in the assembled block. The budget leaves out the following, which only a timing of the assembled block after clock-tree synthesis at the fast corner would check. None was run.

* A difference of more than 40 ps between the clock pins of two units or sub-modules. A tree of the assembled block that balances the flops of units with different own trees moves their clock pins apart by the difference of those trees.
* The part of the block's tree in front of a unit's clock pin. It delays every flop of the unit against the block's clk pin, which adds to the hold needed at a block input and is in no unit layout.
* The delay of the clock gate between itc_acq_seq on clk and itc_acq_line on the gated clock, whose edge is taken as aligned with clk.

Sub-module port budget
----------------------

A sub-module port carries the time at which its signal crosses the boundary, counted from the clock edge at the end of the tree that the neighbours' flops share with the sub-module's own. ``python3 syn/port_sides.py <unit>`` lists the logic on either side of every port. A port driven straight from a flop crosses at 250 ps (clock-to-q at the slow corner and the wire), and a port that goes straight to a flop crosses at the period less 250 ps. start and abort leave the flops of itc_ctl at 400 ps, with 100 ps for every level of glue after them. Where both sides have logic, the period is split in proportion to the logic depth of each side. The unit's own ports keep the unit budget.

The ports are timed against the real clock, whose edge is ideal at a port. A setup input delay therefore adds 200 ps, the insertion delay of a unit's tree at the slow corner, and a setup output delay gives it up. Hold takes the port hold budget above.

A layout of a sub-module times each crossing only in part.

* Both sides of a crossing charge the setup uncertainty, so 50 ps is left for the skew between the trees of two layouts.
* The gated clock of itc_acq is taken as ideal and aligned with clk, so the crossings between itc_acq_seq on clk and itc_acq_line on the gated clock leave out the delay of the gate.
* The ports that take the unit budget get no allowance for the glue in front of them.

Only a timing of the assembled units, or port delays referenced to a clock pin of the sub-module's own tree at each corner, would close these points, and neither was run.

The following paths have logic on both sides of a sub-module port, so the layouts time each only in part, and only ``make synth`` of the unit and of the whole block times it whole.

* itc_acq: the coefficient select of the preamble, active or staged block into the term select and first adder stage of each itc_acq_tree, start and abort through the operation state into the enables of itc_acq_line, itc_acq_seq and itc_acq_stat, and the lane flags of each window, gated by valid in itc_acq_line, into the tap and symbol numbers of itc_acq.
* itc_trk: the sample window into the first stage of each itc_trk_farrow, the lead of a frame from itc_trk_frame through the early-slip decision of itc_trk_delay and back into the framing, the framing flags into itc_trk_delay and the stream registers of itc_trk, the rate, seed flag and lane phases of itc_trk_delay into the registers of itc_trk, the event valid into itc_trk_dll and itc_trk_carrier, the prompt product into itc_trk_cordic, and start and abort through the framing run into every sub-module.

Gated correlator clock
----------------------

The delay line and adder trees of the correlator run on a gated clock. Its timing is taken from the itc_acq_stat_gated layout with ``make pnr UNIT=itc_acq_stat_gated`` and ``make pnr-clock-gate UNIT=itc_acq_stat_gated``, the clock-tree stage with GATE_STAGE=4_cts. Every slack is positive at both corners after clock-tree synthesis and after routing.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Stage and endpoints
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - After routing, gated registers
     - +642 ps
     - +24 ps
     - +1,410 ps
     - +15 ps
   * - After routing, the gate's enable
     - +2,124 ps
     - +154 ps
     - +2,202 ps
     - +107 ps
   * - After clock-tree synthesis, gated registers
     - +670 ps
     - +0.9 ps
     - +1,428 ps
     - +12 ps
   * - After clock-tree synthesis, the gate's enable
     - +2,142 ps
     - +135 ps
     - +2,217 ps
     - +90 ps

After routing, the 441 gated registers sit at an insertion delay of 198 to 229 ps at WC and 105 to 124 ps at BC, against 201 to 227 ps and 109 to 130 ps for the 234 ungated ones.

Gate-level simulation
---------------------

The cells are simulated from the functions in the platform's Liberty files. Verilator 5.052 mis-evaluates the sequential primitives of the platform's Verilog cell models. With them, the itc_led netlist in place of the RTL gave LED_RESULT 0x28090009 in test_listen.py target_one_decision_time against 0x28030003 from the model, and in a unit-level comparison with the RTL under the same listen sweep the netlist wrote other ADE counts from the first integration pair on and committed its result two cycles late. Icarus on the same cell models, and Verilator on cells built from the Liberty functions, both matched the RTL in every written ADE word and in the result.

The platform has no usable simulation model of the RAM macros. fakeram7_128x64 is a black box, and the fakeregfile_128x64 model ORs each write into the stored word. The gate-level runs therefore use the models in dv/gate, which follow the flop versions of the wrappers. The clock-gate cell also uses a model in dv/gate, because its Liberty entry is a state table that Yosys does not turn into a function.

Reset from an unknown state
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-reset UNIT=<unit>`` runs a unit's netlist from ``make synth UNIT=<unit>``, or with GATE_FROM=pnr the routed netlist of ``make pnr``. The whole block's netlist comes from ``make synth`` and runs with UNIT=itc_top. Every flop and RAM output starts unknown, and every input is held at zero or, with GATE_INPUTS=unknown, is unknown until the release of rst_n and zero after it, as the interface specification lets the inputs float during reset. rst_n falls 0.5 ns before the first clock edge and the outputs are checked 0.5 ns later, before any edge, because the reset is asynchronous and clears the control state at once. They are checked again one cycle after the release and after 16 further cycles.

Any unknown output bit fails the check, except in the fields that it leaves out. Those are the data fields that travel under a valid or request bit of the same port, are read only while that bit is asserted and are not cleared by the unit's reset rule: the samples and tags of the streams, the result figures under their valid bit, the addresses of the read requests and the data of the read answers. The check prints each of them with the section of the specification that allows it, and prints those that are unknown. The whole block's netlist leaves out nothing. A copy of the itc_tx netlist with the reset of the rf_tx_on flop tied off fails the check with rf_tx_on unknown in reset, although that flop is known again after one clock edge.

The synthesized netlists of itc_cir, itc_ctl, itc_dem, itc_fpd, itc_rxin, itc_sfd and itc_trk are of this state. The rows of the whole block are of its netlist from before the code sidelobe check was made serial, which changed the RTL of itc_ctl, and the whole block's netlist of this state was not run, because its run needs about 8.3 GB beside the layouts. Each netlist comes from the synthesis step of ``make synth`` or ``make pnr``, which run the same configuration. The rows marked as of an earlier state are netlists of itc_tx, itc_led, itc_sts and itc_acq from before the receive-fault changes. The RTL of these four units has changed since only in its comments, and the shared package has only gained constants and a function that they do not read, so ``make synth`` gives them the same design in this state. The routed netlists of itc_tx and itc_led are of their layouts on the present constraints, which have the RTL of this state, and that of itc_sfd is of its layout of this state. The routed netlists of the other units were not run.

Compile and run times are wall-clock on the shared machine, at a load average of 4 to 9 for the runs of this state and about 20 for those of the earlier state, and the memory is the peak of the compile.

.. list-table::
   :header-rows: 1
   :widths: 22 24 10 9 9 10 16

   * - Unit
     - Netlist
     - Cells
     - Compile
     - Run
     - Memory
     - Result
   * - itc_tx
     - synthesized, earlier state
     - 6,994
     - 1 s
     - 1 s
     - 93 MB
     - every control output known
   * - itc_led
     - synthesized, earlier state
     - 8,884
     - 1 s
     - 1 s
     - 114 MB
     - every control output known
   * - itc_sts
     - synthesized, earlier state
     - 19,653
     - 9 s
     - 8 s
     - 215 MB
     - every control output known
   * - itc_rxin
     - synthesized
     - 21,113
     - 1.5 s
     - 1.2 s
     - 234 MB
     - every control output known
   * - itc_cir
     - synthesized
     - 42,951
     - 3.0 s
     - 2.2 s
     - 456 MB
     - every control output known
   * - itc_sfd
     - synthesized
     - 49,578
     - 3.4 s
     - 3.0 s
     - 538 MB
     - every control output known
   * - itc_fpd
     - synthesized
     - 53,838
     - 3.6 s
     - 2.9 s
     - 550 MB
     - every control output known
   * - itc_dem
     - synthesized
     - 55,996
     - 4.1 s
     - 3.8 s
     - 637 MB
     - every control output known
   * - itc_trk
     - synthesized
     - 73,649
     - 5.7 s
     - 4.9 s
     - 786 MB
     - every control output known
   * - itc_acq
     - synthesized, earlier state
     - 99,100
     - 11 s
     - 10 s
     - 1.2 GB
     - every control output known
   * - itc_ctl
     - synthesized
     - 62,079
     - 5.3 s
     - 5.3 s
     - 823 MB
     - every control output known
   * - itc_top (whole block)
     - synthesized with ABC_AREA=1, mapped module by module, before the serial sidelobe check
     - 766,870
     - 64 s
     - 53 s
     - 8.3 GB
     - every control output known
   * - itc_top, inputs unknown in reset
     - synthesized with ABC_AREA=1, before the serial sidelobe check
     - 766,870
     - 68 s
     - 50 s
     - 8.3 GB
     - every control output known
   * - itc_tx
     - routed, present constraints
     - —
     - 0.7 s
     - 0.4 s
     - 96 MB
     - every control output known
   * - itc_led
     - routed, present constraints
     - —
     - 0.7 s
     - 0.6 s
     - 115 MB
     - every control output known
   * - itc_sfd
     - routed
     - —
     - 3.6 s
     - 4.3 s
     - 547 MB
     - every control output known

``make gate-reset`` runs units only. On the sub-module netlists it stops for want of a clock or reset port, a package constant or a source file, and on itc_acq_seq it finds the block code outputs (cur_plus, cur_minus, cur_n_minus and their staged copies) unknown in reset. They are registers without a reset, and the synthesized netlist of itc_acq, which contains them, has every control output known.

Top-level cases on a unit netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top UNIT=<unit>`` replaces the unit's RTL by its synthesized netlist in all four instances of the top-level testbench and runs the unit's cases of dv/gate/gate_top.py. The checkers of the swapped unit and of its sub-modules are left out, because they bind to internal signals of the RTL, and the checkers of every other unit stay in. The case's own comparison with the model decides the result. CPU time covers the Verilator build and the run, with ITC_BUILD_JOBS=2 on the shared machine. The memory is the peak of one process, which is Verilator's translation of the netlist.

The rows of itc_cir, itc_ctl, itc_fpd and itc_sfd run the synthesized netlists of this state in the reset table. For itc_ctl the cases of this state add the refusals of the shift and payload rules at their boundaries, a receive at the boundary code and a receive opened inside a payload at the spacing boundary. For itc_fpd they add a first path more than half a symbol ahead of the path that acquisition holds (first_path_beyond_half_symbol). The rows marked as of an earlier state run the netlists of that state, whose RTL is the same, and the itc_dem netlist of this state has the same 55,996 cells. Before its sidelobe check was made serial, the itc_ctl netlist of 180,590 cells took 33 minutes to build and run the same four cases, 14 minutes of it in Verilator's translation at 12.9 GB. The builds of itc_trk and itc_rxin were stopped, in Verilator's translation at 6.6 GB and in the C++ compile, when a layout in detailed routing needed the memory, and were not run again. No top-level case has been run on the whole block's netlist.

.. list-table::
   :header-rows: 1
   :widths: 11 20 41 10 9 9

   * - Unit
     - Netlist
     - Top-level case
     - Result
     - CPU time
     - Memory
   * - itc_tx
     - synthesized, earlier state
     - test_tx.py frame_across_timebase_wrap
     - passed
     - 383 s
     - —
   * - itc_led
     - synthesized, earlier state
     - test_listen.py target_one_decision_time
     - passed
     - 373 s
     - —
   * - itc_sts
     - synthesized, earlier state
     - test_sts.py commit_order_and_end
     - passed
     - 633 s
     - —
   * - itc_rxin
     - synthesized
     - test_rx.py single_path
     - not run, the build was stopped for memory
     - —
     - —
   * - itc_cir
     - synthesized
     - test_rx.py single_path
     - passed
     - 829 s
     - 3.8 GB
   * - itc_sfd
     - synthesized
     - test_rx.py single_path
     - passed
     - 1,049 s
     - 4.5 GB
   * - itc_fpd
     - synthesized
     - test_rx.py single_path, test_first_path_window.py first_path_beyond_half_symbol
     - passed
     - 1,185 s
     - 4.6 GB
   * - itc_dem
     - synthesized, earlier state
     - test_payload.py loop_back_short_payloads
     - passed
     - 1,349 s
     - —
   * - itc_trk
     - synthesized
     - test_rx.py single_path
     - not run, the build was stopped for memory
     - —
     - —
   * - itc_acq
     - synthesized, earlier state
     - test_rx.py single_path
     - passed
     - 1,686 s
     - 8.9 GB
   * - itc_ctl
     - synthesized
     - test_regs.py read_write_strobes, test_rx.py single_path and the 5 cases of test_code_shift.py and test_payload_spacing.py
     - passed
     - 578 s (906 CPU-seconds)
     - not recorded

The netlist builds were run with the default seed only.

Unit cases on the itc_tx netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate`` takes the itc_tx netlist of ``make synth UNIT=itc_tx`` through the reset check and then runs the 7 cases of the itc_tx unit testbench on Verilator with the netlist in place of the RTL, its cells built from the Liberty functions. Every control output is known in reset, after it and after 16 idle cycles, and all 7 cases pass. An inverted flop-driven output of the netlist (tx_pulse_pos[1] or tx_fine_delay[0], on a copy outside the repository) fails all 7.

CI run time
-----------

``.ci/run`` runs the six CI targets in order. The requirements aim at ten minutes for lint, test and elab and at half an hour for all six, and CI stops a run at two hours. The first run below is of a clean clone with an empty HOME, and the others are of earlier states.

.. list-table::
   :header-rows: 1
   :widths: 28 9 9 8 10 8 9 9 10

   * - Machine
     - Total
     - CPU
     - Lint
     - Test
     - Elab
     - Coverage
     - Formal
     - Mutants
   * - Eight otherwise idle cores, a clean clone of this state before its last documentation commits (763 cases, 38 mutant rows)
     - 20.9 min
     - 119 min
     - 6 s
     - 12.2 min
     - 6 s
     - 6 s
     - 1.5 min
     - 6.9 min
   * - Eight cores shared with layouts and gate-level runs, TEST_JOBS=3, this state before its last documentation, config and coverage-exclusion commits (673 cases). make coverage failed on an exclusion row whose line the CMD wait had removed, and passed on the same build once the row was dropped
     - 35.6 min
     - 102 min
     - 7 s
     - 23.2 min
     - 5 s
     - 6 s
     - 1.4 min
     - 10.7 min
   * - Eight cores shared with one layout in detailed routing and model runs, this state of the design before its last case changes (662 cases, one of them a strict xfail that passed and so failed the run, 38 mutant rows)
     - 43.7 min
     - 176 min
     - 23 s
     - 23.7 min
     - 10 s
     - 6 s
     - 2.1 min
     - 17.3 min
   * - Eight cores shared with two or three layouts in routing, an earlier state (632 cases, 38 mutant rows)
     - 49.2 min
     - 173 min
     - 19 s
     - 26.7 min
     - 11 s
     - 5 s
     - 1.7 min
     - 20.2 min
   * - Eight cores, nothing else running, an earlier state
     - 30.2 min
     - 155 min
     - 17 s
     - 15.1 min (376 cases)
     - 15 s
     - 9 s
     - 4.0 min
     - 10.4 min (30 rows)
   * - Two cores (taskset -c 0,1), the other six busy with other work
     - 79.3 min
     - 150 min
     - 16 s
     - 53.5 min
     - 15 s
     - 11 s
     - 4.9 min
     - 20.2 min
   * - Eight cores shared with two layouts in detailed routing, an earlier state
     - 32.8 min
     - —
     - 10 s
     - 22.2 min (413 cases)
     - 9 s
     - 7 s
     - 3.2 min
     - 6.9 min
   * - Eight cores, nothing else running, a state with 501 cases
     - 15.5 min
     - —
     - 7 s
     - 8.1 min (501 cases)
     - 6 s
     - 5 s
     - 1.8 min
     - 5.2 min
   * - Four cores (taskset -c 0-3) of a machine running one layout in detailed routing on the other cores, the state with 501 cases
     - 29.0 min
     - —
     - 8 s
     - 18.5 min (501 cases)
     - 6 s
     - 4 s
     - 1.8 min
     - 8.3 min
   * - Four cores (taskset -c 4-7) of a machine running layouts, synthesis and gate-level runs on the other cores at a load average of 13 to 22, an earlier state
     - 62.0 min
     - 150 min
     - 13 s
     - 47.2 min (426 cases)
     - 12 s
     - 8 s
     - 3.1 min
     - 11.1 min

An earlier state needed about 150 CPU-minutes and finished on two cores 41 minutes inside the two-hour limit, with lint, test and elab at 15.5 minutes on eight cores. A later state with 501 cases took 15.5 minutes on eight idle cores. The present state needs about 176 CPU-minutes, so two idle cores are expected near 90 minutes, inside the two-hour limit with little margin. It was not timed on idle or on two cores.

The instrumented itc_tb build (about 15 CPU-minutes) is the longest step that cannot be split. The two 1,000-packet ranging cases of the model take about 10 CPU-minutes each, and a mutant row of a unit without a unit testbench recompiles most of the top-level model. Verilator's --inline-mult 1, which shares one class among the four instances, cut the C++ compile by only 4%, saved no mutant recompile and changed a checker outcome, so it is not used.
