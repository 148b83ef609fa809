Beatrice-MCR synthesis
======================

The block is synthesized for the ASAP7 platform at its slow corner, from the RVT cells of the SS libraries. The RAM wrapper maps every array over 4,096 bits to the platform's fakeram macros: the jitter buffer to six ``fakeram7_2048x39``, the coefficient table to two by two ``fakeram7_2048x39`` and the timestamp store to one ``fakeram7_128x64``. The port FIFOs stay in flops. Every ``bmcr_clock_gate`` becomes the platform's integrated clock gate ``ICGx1_ASAP7_75t_R``, which replaces the hold multiplexers of the register unit's words and counters, of the FIFO entries and of the rate estimator's loop state.

The constraints in ``syn/bmcr.sdc`` define the core clock at 2,604 ps and the bit clock at 40,690 ps, and give every data port a minimum and a maximum delay. Paths between the two clocks have no hold check, and each has a maximum delay from its launching flop with the clock latency left out. Every path into the core clock and every path from a port FIFO's Gray write pointer must take less than one core period, because the write pointer can move every core cycle and the core reads a port's report two core cycles after its toggle. The other paths into the bit clock (the FIFO entries and the port's rate and channel count, which are read only after a pointer or the enable has crossed) must take less than one bit period. Synthesis and layout report the worst path of each kind. Resets are not timed before placement, because they are unbuffered until then. The word clock is timed into the bit-clock capture flop from its input delay after the falling edge of ``bclk_i``, and it is cut into the core clock, which samples it through a synchronizer.

``make synth`` runs the synthesis and writes a report with the cell count outside the macros, the multiplier count from the Yosys statistics after a coarse synthesis, the worst setup slack of each clock and the ten worst paths. The target fails when a step fails or a report section is missing, and marks a missed figure as such.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - result
   * - standard cells outside the macros
     - fewer than 40,000
     - 39,524, of them 208 clock gates
   * - multipliers
     - exactly 2
     - 2, both in the resampler
   * - worst setup slack, core clock
     - 0 ps or more
     - 53.0 ps, from the resampler's weight operand through its interpolating multiplier into the scale register
   * - worst setup slack, core clock, synthesis estimate of the layout
     - 0 ps or more
     - 4 ps
   * - worst setup slack, bit clock
     - 0 ps or more
     - 2,368 ps, on a Gray write pointer under its crossing bound of one core period
   * - worst crossing path into the core clock, under one core period
     - 0 ps or more
     - 2,013 ps
   * - word clock capture slack
     - 0 ps or more
     - 12,315 ps

By unit the largest parts are the scheduler (11,166 cells), the ingress (5,551), the rate estimator (4,276), the resampler (3,350), the registers (3,220) and the four codec ports (4,255 together). The unit specification's area plan gives every unit's figure before and after the area work. The synthesis optimizes across units and builds for its own estimate of the layout, trading the time that the estimate leaves to spare for area, so the worst path of the netlist and its slack move from build to build by some tens of picoseconds when unrelated logic changes. The netlist timed with ideal clocks, the estimate of the layout and the layout itself all meet the core clock.

Layout
------

``make pnr`` synthesizes the block as above and lays the netlist out with the router under the stock OpenROAD flow scripts for ASAP7. The settings are in ``syn/config.mk`` and the constraints are the same ``syn/bmcr.sdc``. In layout the recovery and removal checks at the asynchronous reset pins are timed, because the flow buffers the resets from placement on. The flow times the block at two corners, WC (SS libraries) and BC (FF libraries), with the macros' Liberty files at both. The eleven macros are placed by the flow's macro placer with a halo of 2 um, on a die of 260 by 260 um. The run folder is ``$(BUILD)/pnr``.

The target reads the routed database with extracted parasitics and writes ``$(BUILD)/pnr/report.txt``. A layout passes when every net with two or more terminals is routed, the router reports no DRC violation, and the worst setup and hold slack of each clock is non-negative at both corners. The report also gives the synthesis cell count against the whole-block limit of 40,000. A block past that limit must be laid out at reduced sizes or unit by unit, so its whole-block layout is a trial and is marked as a missed figure. The target fails on a missed figure, and on a missing or unreadable report section.

Whole-block layout
~~~~~~~~~~~~~~~~~~

The block is under the whole-block limit in synthesis and is laid out whole. The macro placer puts the ten tall macros side by side along the lower and right edges and the timestamp store near the upper right corner, and the run takes a few minutes on four cores, synthesis included. The figures below come from one run of ``make pnr`` on the RTL of this release with three cores, which took about five minutes, synthesis included.

.. list-table::
   :header-rows: 1

   * - figure (``make pnr``)
     - requirement
     - result
   * - standard cells after synthesis
     - fewer than 40,000 for a whole-block layout
     - 39,524
   * - logic cells after layout, clock tree and repair buffers included
     -
     - 45,696 (7,222 um2)
   * - tie cells after layout
     -
     - 1,223
   * - fill, decap, tap and end cells
     -
     - 89,744
   * - macros
     -
     - 11 (34,231 um2)
   * - core area
     -
     - 62,429 um2
   * - unrouted nets, of 48,858
     - none
     - 0
   * - router DRC violations
     - none
     - 0
   * - worst setup slack, core clock, WC and BC
     - 0 ps or more
     - 361 ps and 795 ps
   * - worst hold slack, core clock, WC and BC
     - 0 ps or more
     - 34 ps and 14 ps
   * - worst setup slack, bit clock, WC and BC
     - 0 ps or more
     - 2,412 ps and 2,519 ps, on a Gray write pointer under its crossing bound
   * - worst hold slack, bit clock, WC and BC
     - 0 ps or more
     - 69 ps and 25 ps
   * - worst crossing path into the bit clock, WC and BC
     - 0 ps or more under its maximum delay
     - 2,412 ps and 2,519 ps (the Gray write pointers, bound one core period)
   * - worst crossing path into the core clock, WC and BC
     - 0 ps or more under its maximum delay
     - 2,134 ps and 2,383 ps (one core period)

Before the area work the block, then 50,583 cells in synthesis and past the limit, was laid out whole once as a trial with the same settings. It also routed with no DRC violation and met setup and hold at both corners (321 ps and 689 ps of setup slack on the core clock), with 56,660 logic cells after layout.

In the layout of this RTL the worst setup path of the core clock at WC runs within the time base, from its local time register into its advance register, and at BC from ``apb_req_i`` to ``apb_rsp_o`` within the 30% of the period that each port's delay leaves. The worst hold paths are flop-to-flop stages with little logic between them: in the resampler at WC, into the timestamp store's macro at BC, and in the port's reset synchronizers on the bit clock. The worst crossing into the core clock runs from a port's group report to the scheduler's abort flag of that port. The flow's own final report gives the same worst setup slack and no slew, capacitance or fanout violation.

Layout adds cells to the netlist: the 39,524 cells of synthesis became 45,696 logic cells, mostly buffers for hold, the clock tree and the ports. In the trial before the area work, 4,219 buffers were added (1,883 of them for hold, 351 in the clock tree and 303 at the ports). Note also that ASAP7's only flop with an asynchronous reset has a set pin as well, which the netlist ties high on every such flop. The flow gives each tied pin its own tie cell at floorplan and merges them during placement, so 1,208 remain.

Sign-off checks
~~~~~~~~~~~~~~~

Three targets check the netlists of an existing layout and run after ``make pnr`` in the same build folder. They are not part of ``make pnr`` and are not run in CI.

``make equiv`` proves the synthesized netlist and the routed netlist equal to the RTL, each in one proof of the whole block. The reference is the RTL as synthesis reads it, with the same defines, so the RAM and clock-gate wrappers hold the platform's macros and integrated clock gates. The eleven macros are compared at their pins. The inner stages of the synthesis run serve as hints, and the layout must have been made from the netlist of that run. The routed netlist is the flow's final netlist as written, with its hold and repair buffers, resized cells, tie cells and clock tree. Fill, tap and decap cells are not in that netlist. Both clocks are named. Because there are two of them the proofs run with the control rule off, which means that they check neither glitches on clocks and resets nor the clock-domain crossings. Registers are matched freely rather than one to one, every power-up state of the netlist must behave as some power-up state of the RTL, and an x of the RTL may be taken as any value, because the reference has x where a read can pass the end of an array. Each proof has a wall budget of 30 minutes, and a proof that gives no answer fails the target. The block was proved whole, so no unit was proved apart.

Two faults were planted in copies of the routed netlist to see the check fail. With the inverter before the output buffer of ``irq_o`` replaced by a buffer, the checker reported the netlists different at ``irq_o`` (exit 1) after 10 minutes. With one AND gate of the rate estimator replaced by an OR gate, it gave no answer within a 15-minute budget (exit 2). Either result fails the target, but a fault deep in the logic may end without a counterexample.

``make gate-bringup`` runs the top-level test ``bringup`` on the synthesized and on the routed netlist. The platform's RVT cell models are simulated in four states without timing, and the macros are simulated with the behavioural models in ``dv/gate``, whose read data is valid for one cycle after a read, as in the RTL model of the RAM wrapper. With ``BMCR_NETLIST`` defined the testbench instantiates the netlist and leaves out its binds into the RTL (cover points, port-budget probes and loop monitors). The test's own checks at the ports all run, while assertions inside the RTL do not exist in a netlist.

``make gate-reset-x`` starts each netlist with every flop, latch and macro word unknown and no random start. Both resets are asserted from time zero, for 20 core cycles and 4 bit-clock cycles. The inputs are idle apart from a running word clock at 48 kHz, a counting local time and one APB read of ``ID``, which must return its value. From the release of each reset the test checks that the control outputs are known (neither x nor z) at every edge opposite to the one that launches them.

.. list-table::
   :header-rows: 1

   * - outputs
     - sampled at
     - cycles checked
   * - ``irq_o``, ``apb_rsp_o``, ``axis_rsp_o``, ``synth_freq_valid_o``
     - falling edge of ``clk_i``
     - 40,000 core cycles
   * - ``tdm_fsync_o``, ``tdm_sdata_o``
     - rising edge of ``bclk_i``
     - at least 2,048 bit-clock cycles (2,557 as the test ends)

The figures below were measured on the RTL of this release, from one run of ``make pnr`` followed by each target with seed 1. The planted faults above were run on the layout of an earlier RTL.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - requirement
     - result
   * - synthesized netlist equal to the RTL
     - ``make equiv``
     - proved
     - equivalent in 21 s, 33,173 compare points, none open
   * - routed netlist equal to the RTL
     - ``make equiv``
     - proved
     - equivalent in 20 s, 33,173 compare points, none open
   * - ``bringup`` on the synthesized netlist
     - ``make gate-bringup``
     - passes
     - pass, 9,614 checks and no failure over 2,386 us, in 131 s
   * - ``bringup`` on the routed netlist
     - ``make gate-bringup``
     - passes
     - pass, 9,614 checks and no failure over 2,386 us, in 289 s
   * - control outputs known after reset from unknown values, synthesized netlist
     - ``make gate-reset-x``
     - every cycle checked
     - known in all 40,000 core and 2,557 bit-clock cycles
   * - the same, routed netlist
     - ``make gate-reset-x``
     - every cycle checked
     - known in all 40,000 core and 2,557 bit-clock cycles

No control output stayed unknown, so no flop, latch, clock gate or RAM output was found that leaves reset unknown. Not run on the layout: a simulation with the extracted delays, and a DRC or LVS check of the merged GDS outside the router. The macros have no GDS of their own, so the merged GDS leaves them empty.
