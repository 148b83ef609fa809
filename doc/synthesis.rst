Beatrice-MCR synthesis
======================

The block is synthesized for the ASAP7 platform at its slow corner, from the RVT cells of the SS libraries. The RAM wrapper maps every array over 4,096 bits to the platform's fakeram macros: the jitter buffer to six ``fakeram7_2048x39``, the coefficient table to two by two ``fakeram7_2048x39`` and the timestamp store to one ``fakeram7_128x64``. The port FIFOs stay in flops.

The constraints in ``syn/bmcr.sdc`` define the core clock at 2,604 ps and the bit clock at 40,690 ps as asynchronous groups, and give every data port a minimum and a maximum delay. Resets are not timed before placement, because they are unbuffered until then. The word clock is timed into the bit-clock capture flop from its input delay after the falling edge of ``bclk_i``, and it is cut into the core clock, which samples it through a synchronizer.

``make synth`` runs the synthesis and writes a report with the cell count outside the macros, the multiplier count from the Yosys statistics after a coarse synthesis, the worst setup slack of each clock and the ten worst paths. The target fails when a step fails or a report section is missing, and marks a missed figure as such.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - result
   * - standard cells outside the macros
     - fewer than 40,000
     - 50,583 (missed)
   * - multipliers
     - exactly 2
     - 2, both in the resampler
   * - worst setup slack, core clock
     - 0 ps or more
     - 53 ps
   * - worst setup slack, bit clock
     - 0 ps or more
     - 10,247 ps
   * - word clock capture slack
     - 0 ps or more
     - 12,315 ps

By unit the largest parts are the scheduler (about 10,100 cells), the ingress (about 8,300), the registers (about 8,000), the four codec ports (about 2,000 each), the rate estimator (about 6,100) and the resampler (about 3,200). About 11,400 of the cells are registers.
