Gandaki-CONC layout
===================

The default build synthesizes to about 1,130,000 cells (``make synth``), which is more than the layout flow takes in one run on the machines we share. We therefore lay the design out unit by unit. Each unit is synthesized alone at the slow corner and placed and routed by the stock OpenROAD flow scripts on the IHP SG13G2 platform, from one layout config and one SDC that take their per-unit settings from variables. The full-size design is timed only in its synthesized netlist (``make synth``, and ``make reset-timing`` for the synchronized reset), so the layout results below say nothing about paths that cross from one unit to another. The tools behind each step are named in Tools, Steps.

Units and sizes
---------------

A unit is laid out whole where it synthesizes to about 40,000 cells or fewer. A larger unit is laid out at a reduced size of the same RTL, chosen by defines in its file list under ``syn/layout/``. Two defines of the package are used, and both keep the default build when absent:

- ``GDK_MODULES`` sets the module count of the default configuration. The aligner then builds the lanes of one module, and the register file the gains and thresholds of one module (the cells of the other modules hold their reset values).
- ``GDK_DEPTH`` sets the buffer depth. At 96 words the buffer has 8 rows of 12 banks, with the same four write ports per bank and the same read port.

==================  =====================  ==============  =====================  =================================
Unit                Top module             Cells, whole    Laid out               Reason
==================  =====================  ==============  =====================  =================================
timing              ``gdk_timing``         246             whole
I2C target          ``gdk_i2c_target``     365             whole
register file       ``gdk_regfile``        152,225         1 module (101,184)     gains and thresholds of 144 cells
aligner             ``gdk_aligner``        134,110         1 module (45,067)      36 lanes of 32-offset search
calibration         ``gdk_calib``          42,965          whole
selector            ``gdk_select``         19,877          whole
best choice         ``gdk_best_choice``    55,019          whole
super trigger cell  ``gdk_stc``            16,656          whole
repeater            ``gdk_repeater``       13,424          whole
packer              ``gdk_packer``         26,685          whole
autoencoder engine  ``gdk_ae``             160,051         whole
allocator           ``gdk_alloc``          7,541           whole
buffer              ``gdk_buffer``         131,046         96 words (69,431)      384 words of flops
output formatter    ``gdk_outfmt``         5,151           whole
==================  =====================  ==============  =====================  =================================

The cell counts are those of ``make synth-unit`` with the unit's file list. Calibration and best choice are above 40,000 cells and are laid out whole, because their half-select fan-out and sorting network are the paths we most need to see after layout. The register file stays above 40,000 cells at one module, because the weight set of the autoencoder does not shrink with the module count. It was laid out at that size, which took about 4 minutes. One autoencoder engine is laid out whole although it is four times that size, because its multiplier trees and the half flops that steer them are the paths we most need to see. Its layout took about 3 minutes. The three engines of the default build are copies of it, so one is laid out.

Port delays
-----------

Every input and output has a maximum and a minimum delay against the 12.5 ns clock. Nearly every signal between units leaves a flop, a voter or a single gate and is registered by the unit that takes it (see Gandaki-CONC architecture, Pipeline). We therefore give each side of such a boundary 2.5 ns, a fifth of the cycle, for the other unit's flop and the wire across the die. The minimum input delay of 0.5 ns is the fast clock-to-output time of a flop at the end of the same clock tree, and the minimum output delay is 0 ns.

==========================  ===========  ===========  ===================================================
Ports                       Maximum      Minimum      Reason
==========================  ===========  ===========  ===================================================
inputs from another unit    2.5 ns       0.5 ns       driven from a flop, a voter or one gate
outputs to another unit     2.5 ns       0 ns         registered by the receiving unit
fast command pins           3.75 ns      0.5 ns       chip pins, as in the top-level constraints
input lane pins             3.75 ns      0.5 ns       chip pins, as in the top-level constraints
formatter ``rd_req``        7.0 ns       0 ns         the buffer pops in the same cycle
buffer ``rd_req``           5.5 ns       0.5 ns       formed by the formatter from the registered response
formatter output pins       7.0 ns       0 ns         registered, kept with ``rd_req`` in one group
==========================  ===========  ===========  ===================================================

Two signals cross two units in one cycle. The read request is formed from the registered read response in the formatter and steers the pop in the buffer. We split that cycle as 2.5 ns for the response to arrive, 3 ns in the formatter and 7 ns in the buffer. The buffer's report that the injected word is written (``inject_done``) clears the injection register in the same cycle, because the next write group may follow in the next cycle. The buffer has 5.5 ns for it and the register file 7 ns.

The I2C pins are false paths, as in the top-level constraints. The reset pins of the flops are not timed until placement has buffered the reset net. From clock tree synthesis on, a hook of the layout config drops that exception, and ``rst_n`` is timed for recovery and removal like a registered input, because it is released by the reset synchronizer of the top level. The path from that synchronizer to the reset port of each unit is timed only in the synthesized netlist of the whole chip.

Layout settings
---------------

- The core of each unit is a square of 100 um or more, 20 um inside the die, so that the power ring fits. It is sized for at most about 50 % utilization, or for the pins where the unit has thousands of ports.
- Pins are placed at least two tracks apart. With pins on neighbouring tracks the router left several hundred same-net spacing faults at the die edge of calibration.
- Both corners are timed (slow at 1.08 V and 125 C, fast at 1.32 V and -40 C), with a hold margin of 0.2 ns.
- The flow takes the netlist of our synthesis and does not synthesize again.
- A hook at the end of the flow writes the worst setup and hold slack of each corner and the count of unrouted nets.

Outputs
-------

``make pnr-<unit>`` lays out one unit and ``make pnr`` every unit, then prints the table. The folder ``build/pnr/<unit>/`` holds:

================  ==================================================================
Path              Content
================  ==================================================================
``synth.v``       netlist given to the flow
``synth/``        synthesis reports
``stages/``       inner stages of synthesis, for the equivalence check
``synth.log``     synthesis log
``final.v``       routed netlist, without fill cells
``reports/``      reports of the flow, with ``6_corners.rpt`` from the hook
``logs/``         logs and metrics of the flow
``flow/``         working folder of the flow, with ``results/ihp-sg13g2/<unit>/base/``
================  ==================================================================

Results
-------

Every unit passes at both corners with every net routed and no router DRC violation. The autoencoder engine was laid out whole on a 1900 um core (``make pnr-ae``). Its 5,481 pins, 4,752 of them weights, fit two tracks apart. Synthesis alone left the netlist 1.97 ns short before repair, on the paths from the weights into the dense sums, and placement with timing repair closed them. Its worst setup path now runs from a cell code into a partial sum of the convolution (0.87 ns at the slow corner), and the path from the dense half flop keeps 1.13 ns. The aligner, the selector and the packer were laid out again for the autoencoder mode (``make pnr-packer pnr-select pnr-aligner``), and the register file on the current RTL (``make pnr-regfile``). The register file holds the weight set, and its 11,288 pins set its core side at 2700 um, where the 1700 um core failed pin placement. Its worst setup path is the reset recovery from its reset port into a weight copy (3.39 ns at the slow corner). The allocator, the buffer and the formatter were laid out again when the read response came to carry voted start bits and tags and the lead of the window, and the allocator's error flag learned the discarded packets (``make pnr-alloc pnr-buffer pnr-outfmt``). The buffer's worst setup path is still the injection report (0.915 ns at the slow corner). The other units have not changed since the last full ``make -j4 pnr``, which took 21 minutes with four units laid out at a time. The cells are those after layout, with the port and hold buffers and without fill. Slacks are in ns, from the parasitics extracted from the routed layout.

===========  ========  ======  ========  =======  ==========  =========  ==========  =========  ========  ===
Unit         Size      Cells   Area um2  Die mm2  Setup slow  Hold slow  Setup fast  Hold fast  Unrouted  DRC
===========  ========  ======  ========  =======  ==========  =========  ==========  =========  ========  ===
timing       whole     390     6044      0.020    4.503       0.354      8.129       0.201      0         0
i2c_target   whole     508     8428      0.020    7.815       0.535      8.965       0.197      0         0
regfile      1 module  123664  2034040   7.508    3.390       0.253      6.606       0.181      0         0
aligner      1 module  57778   825723    1.796    6.452       0.235      7.843       0.177      0         0
calib        whole     52831   722164    2.220    3.680       0.296      7.154       0.159      0         0
select       whole     31711   430604    3.386    3.353       0.374      7.237       0.184      0         0
best_choice  whole     64620   762335    1.300    5.979       0.302      8.221       0.190      0         0
stc          whole     20341   258427    0.884    4.723       0.284      7.640       0.183      0         0
repeater     whole     21513   364896    0.792    8.134       0.305      9.112       0.197      0         0
packer       whole     37869   556573    2.372    3.666       0.253      7.270       0.165      0         0
alloc        whole     8437    92298     0.250    3.532       0.283      7.149       0.184      0         0
buffer       96 words  83190   1016250   2.132    0.915       0.422      1.988       0.196      0         0
outfmt       whole     6708    84582     0.270    0.997       0.239      2.030       0.190      0         0
ae           whole     175030  1710510   3.764    0.869       0.378      6.197       0.170      0         0
===========  ========  ======  ========  =======  ==========  =========  ==========  =========  ========  ===

Best choice places its entries by rank, one level of compares a stage, and keeps 5.98 ns at the slow corner. In calibration the worst path ends at the ``cal`` output. The buffer has the least slack of all (0.92 ns), in its injection report. The formatter keeps 1.00 ns, from the visible count of the read response to the read request under the 7 ns output delay, where it had 0.57 ns while it voted the start bits itself.

The hold slacks are below the 0.2 ns margin in places, because the margin steers the repair and is not a limit. The die of the wide units is set by their ports, which is why select has a cell utilization of about 14 % and the register file of about 28 %.

Not run: the KLayout DRC and LVS decks of the PDK on the merged GDS, and any layout of the default build as a whole.
