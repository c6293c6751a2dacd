Gandaki-CONC architecture
=========================

The block runs on one 80 MHz clock, and a bunch crossing is two core cycles. The I2C pins are sampled in that clock through the synchronizer wrapper, and there is no second clock domain. Everything upstream of the shared buffer runs at the full input rate and never stalls. The buffer is the only place where data waits, and the allocator's truncation is the only flow control. The output lanes take one word each per crossing and never stall either. The ports and registers are specified in Gandaki-CONC interface.

Units
-----

.. code-block:: text

    36 lanes --> aligner --> calibrate --> select --> packer --> buffer --> formatter --> 12 lanes
                                                        |  ^                   |
                                                        v  |                   |
                                                      allocator <---- drained words
    fast commands --> timing --> crossing boundary, counters, soft resets to every unit
    I2C --> I2C target --> register file (triplicated) --> configuration to every unit

==========================  ==========================================  ==============================================================
Unit                        Modules                                     Job
==========================  ==========================================  ==============================================================
Fast command and timing     ``gdk_timing``                              decodes the fast command, fixes the phase, keeps the crossing
                                                                        id, bunch and orbit counters, issues the soft resets
I2C target                  ``gdk_i2c_target``                          byte access to the register bus at the pin address
Register file               ``gdk_regfile``, ``gdk_regfile_status``,    triplicated configuration with vote and refresh, staging,
                            ``gdk_regfile_ae``, ``gdk_tmr_reg``,        status, counters and snapshot, the weight set of the
                            ``gdk_tmr_copy``                            autoencoder
Input aligner               ``gdk_aligner``, ``gdk_lane_align``         bit alignment, lock, latency, delay, crossing-id check
Decompress and calibrate    ``gdk_calib``, ``gdk_cell_cal``,            decode, gain multiply, recompress, module sum
                            ``gdk_sum``
Threshold selector          ``gdk_select``                              threshold compare, mask, kept count
Best choice                 ``gdk_best_choice``                         top 16 of each module by a sorting network, first ``N`` sent
Super trigger cell          ``gdk_stc``                                 group sums of four cells and the index of the largest
Repeater                    ``gdk_repeater``                            repeater count, raw codes held for the sending crossings
Autoencoder                 ``gdk_ae``, ``gdk_ae_conv``,                quantized network of one module, 16 latent values
                            ``gdk_ae_dense``
Packer                      ``gdk_packer``, ``gdk_compact``,            two compaction pipelines and packet word assembly
                            ``gdk_pack_words``
Allocator                   ``gdk_alloc``                               reservations, pool, caps, rotating grant, occupancy
Shared buffer               ``gdk_buffer``, ``gdk_buffer_bank``         circular word FIFO over banks of flops, the bank being the
                                                                        memory wrapper, SECDED encoders and the error injection
Output formatter            ``gdk_outfmt``, ``gdk_ecc_dec``             striping, idle and status words, buffer-reset flush and switch,
                                                                        SECDED decoding, voting and error counts
Synchronizers               ``gdk_reset_sync``, ``gdk_sync_2ff``        the only synchronizers in the design
==========================  ==========================================  ==============================================================

The package ``gdk_pkg`` holds the build configuration struct, the widths, the word formats, the structs passed between units and the constant functions for the number formats and the allocator limits. Every unit takes the configuration as the parameter ``CFG`` and its request and response structs as type parameters. The four mode units are instantiated only where the configuration's option flags are set. In the minimal build their outputs are tied to zero, the register file maps their ``Mode`` values to threshold and clears the autoencoder select bits, and the weight set of the autoencoder is left out.

Build configurations
--------------------

The file list chooses the build. ``rtl/gdk_conc_minimal.f`` defines ``GDK_BUILD_MINIMAL``, and the package then selects ``GDK_CFG_MINIMAL`` instead of ``GDK_CFG_DEFAULT``. The limits ``T``, ``K`` and ``H`` are computed from the configuration by constant functions (``occupancy_limit``, ``drain_rows``, ``headroom``).

=========  =======  =====  ===========  ============  =====  =====  ============  ===============
Build      Modules  Cells  Input lanes  Output lanes  Banks  Depth  Largest       Optional modes
                           per module                               packet
=========  =======  =====  ===========  ============  =====  =====  ============  ===============
default    3        48     12           12            12     384    21 words      all four
minimal    3        48     12           12            12     384    21 words      none
proof      2        12     3            8             8      16     6 words       none
=========  =======  =====  ===========  ============  =====  =====  ============  ===============

Only the allocator and the buffer are elaborated in the proof build, and the buffer path testbench adds the formatter. There ``T`` is 16 at every lane count and ``H`` is 23, 13, 10, 9, 8, 7, 7 and 7 for one to eight lanes.

The proof build has two modules and 16 words, and the formal proofs need a valid configuration with both modules enabled, which takes ``2H <= 16``. The headroom only shrinks with more lanes, and the buffer needs a bank count that divides the depth and is at least the lane count. We therefore gave the proof build 8 output lanes and 8 banks instead of 4 and 4, and changed nothing else.

- At 5 lanes both modules fit with no reservation and caps of at least 8.
- At 6 to 8 lanes ``H`` is 7, and 2 words are left for reservations or full packets in the pool.
- At 2 to 4 lanes only one module can be enabled, and at 1 lane none.

Note that a valid setting of the proof build accepts full packets of at most 2 words, so its buffer never holds more than a few words. A proof that needs a full buffer must use settings that raise the configuration error.

Interfaces between units
------------------------

Every unit takes its crossing boundary from ``tick.first`` and from nothing else. We count cycles from ``a``, the cycle of ``aligned.valid``, which is always a ``tick.first`` cycle, and write ``v = a + 5`` for the cycle of ``sel.valid``.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Signal
     - From, to
     - Contents and timing
   * - ``tick`` (``gdk_tick_t``)
     - timing, every unit
     - ``run``, ``first``, ``xid``, ``bunch``, ``orbit`` and one pulse per command, all registered. For a phase-fixing strobe in cycle ``s``, ``run`` is 1 from ``s + 1`` and ``first`` is 1 in ``s + 2``, ``s + 4`` and so on. A word taken in cycle ``c`` acts in ``c + 2``, where its pulse is high with ``first`` and the counters show their new values.
   * - ``reg_req``, ``reg_rsp``
     - I2C target, register file
     - One-cycle byte requests. The read data come with ``reg_rsp.valid`` exactly one cycle after the request.
   * - ``ctrl``, ``gain``, ``threshold``
     - register file, every unit
     - Voted values. The active enables, reservations, caps and lane count change in the cycle after ``buffer_apply``, and ``ref_latency`` at the end of the ``tick.link_reset`` cycle. ``gain`` and ``threshold`` change only as a ``tick.first`` cycle begins.
   * - ``aligned`` (``gdk_aligned_t``)
     - aligner, calibration
     - ``valid`` in ``a``. The 36 words and the token hold in ``a`` and ``a + 1``. The token carries the aligned crossing counter, the module error flags, and the mode, mask, best-choice count and repeater period taken from ``ctrl`` in ``a - 1``.
   * - ``cal`` (``gdk_cal_t``)
     - calibration, selector
     - Half 0 (lanes 0 to 5 of every module) in ``a + 3``, half 1 in ``a + 4``, with the token. ``sum`` holds the half-0 partial sum, then the whole module sum. Gains are read in ``a`` and ``a + 1``.
   * - ``sel`` (``gdk_sel_t``)
     - selector, packer
     - ``valid`` in ``v``, all three modules hold in ``v`` and ``v + 1``. Keep mask, 48 codes, count, 24-bit sum and the token fields. All 144 thresholds are sampled in ``a + 3``.
   * - ``best_fields``, ``super_fields`` (``gdk_mode_fields_t``)
     - best choice and super trigger cell, packer
     - 26 fields per module, read by the packer in ``v + 3`` for modules 0 and 1 and in ``v + 4`` for module 2. Both units take ``cal``. The packer clears every field at or past the packet's count.
   * - ``repeat_fields``, ``rpt_send``
     - repeater, packer
     - ``rpt_send`` in ``v`` and ``v + 1``, one bit per module in repeater mode whose crossing sends. The fields hold the 48 raw codes, timed like the other modes. The repeater takes ``aligned``.
   * - ``alloc_req``
     - packer, allocator
     - In ``v + 1``, ``packet_words(count)`` for every module, enabled or not, with the count of the module's mode.
   * - ``alloc_rsp``
     - allocator, packer
     - In ``v + 3``, exactly two cycles after the request. ``write``, ``truncate`` and ``error`` per module.
   * - ``buf_wr`` (``gdk_buf_wr_t``)
     - packer, buffer
     - Modules 0 and 1 in ``v + 4`` (packets 0 and 1), module 2 in ``v + 5`` (packet 0). A packet is visible to the reader from the cycle after its write.
   * - ``rd_req``, ``rd_rsp``
     - formatter, buffer
     - The formatter samples in every ``tick.first`` cycle. The registered response shows in cycle ``x + 1`` the buffer of cycle ``x``, so the row sampled in ``a + 10`` is popped in ``a + 11``. It carries the voted start bit and module tag of every visible word, a copies-differ bit, the data and check bits as stored, and the number of visible words ahead of the first voted start.
   * - ``out_word``, ``out_strobe``
     - formatter, pins
     - Two cycles after the sample, in ``a + 12`` for the row sampled in ``a + 10``.
   * - ``drain``
     - formatter, allocator
     - Words per module of a row, with its ``out_strobe``. A request in cycle ``q`` sees the drains reported up to ``q - 1``. The packets per module that a discard dropped, two cycles after the discard cycle.
   * - ``flush``
     - formatter, allocator
     - Level, from the ``tick.buffer_reset`` cycle to the cycle after the sample of the switch row. The allocator holds the occupancy and the grant start at zero meanwhile.
   * - ``discard``
     - formatter, buffer
     - Level, from the second cycle after the row that ends the finished packet is sampled, to the end of ``flush``.
   * - ``buffer_apply``
     - formatter, allocator and register file
     - Pulse in the sample cycle of the switch row.
   * - status structs
     - every unit, register file
     - Event pulses for the counters and sticky bits. ``alloc_status`` comes with the response and ``align_status`` with ``aligned.valid``, except ``xid_mismatch`` one cycle later and ``snap_valid`` in the cycle after ``tick.snapshot``. ``timing_status`` comes in the cycle after the strobe, or after the first cycle of a crossing without one.
   * - ``unlocked``, ``overflow``, ``config_error``
     - top, register file, formatter
     - Levels for the status word.

Pipeline
--------

The aligner hands calibration all 36 words of a crossing in a ``tick.first`` cycle. Calibration takes the first half of every module in that cycle and the second half in the next, so 72 multipliers serve 144 cells. The half select that steers the codes and gains into the multipliers is kept in one flop per cell, because a single flop would drive the multiplexers of all 72 cells. The module sum stays in carry-save form through calibration, and one 24-bit adder resolves it on the way into the selector. The kept count of half 0 is formed a cycle before that of half 1. The packer compacts modules 0 and 2 in pipeline A and module 1 in pipeline B, each a prefix count feeding a six-level log shifter at two levels a cycle, and forms the module-sum code in the first compaction cycle. The writes land in the cycle before and the cycle of a ``tick.first``, so modules 0 and 1 leave in the very next row.

=======================  ==================================================================
Cycle                    Step
=======================  ==================================================================
``a - 4`` or ``a - 3``   word that completes the candidate arrives
``a - 2``                header search, lock decision, aligned crossing counter
``a - 1``                delay line, crossing-id check
``a``, ``a + 1``         ``aligned.valid``, decode and multiply half 0, then half 1
``a + 3``, ``a + 4``     calibrated halves, thresholds sampled in ``a + 3``
``a + 5``                ``sel.valid``, modules 0 and 1 enter compaction
``a + 6``                module 2 enters compaction, allocation request
``a + 8``                allocation response
``a + 9``, ``a + 10``    buffer writes of modules 0 and 1, then of module 2
``a + 10``               row sampled
``a + 12``               ``out_strobe``, first words of modules 0 and 1
``a + 14``               ``out_strobe``, first row that can carry module 2
=======================  ==================================================================

The built pipeline against the latency budget:

==================================================================  ==========  ==========
Stage                                                               Budget      Built
==================================================================  ==========  ==========
Lane input register, bit select, header check, delay line           2           3
Wait for the fixed phase                                            0 to 1      0 to 1
Decode, multiply, shift, recompress                                 3           3
Select, kept count, sum, compaction, word assembly, allocation      5           6
Buffer write, visible the next cycle                                1           1
Buffer read, lane rotation, output register                         2           2
Wait for the output slot                                            0 to 1      0
Total                                                               13 to 15    15 to 16
==================================================================  ==========  ==========

The total meets the empty-buffer bound of 16 cycles when ``D`` equals the largest lane latency, and the full-buffer case adds at most 32 rows to it. Every mode has the same latency, because the mode units deliver their fields in the cycle in which the packer assembles the compacted fields of a threshold packet.

Fixed-length modes
------------------

The packer knows each module's count when ``sel.valid`` comes, so the allocation request is sized by mode in the same cycle as for threshold packets. Best choice sends ``N``, the super trigger cell 12, the repeater 26 fields or none, and the autoencoder ``ceil(16 W / 13)``. The autoencoder select bit and ``W`` travel in the crossing token and reach the packer with ``sel``, so the select bit overrides the module's mode in the same cycle. In the word-assembly cycle the packer takes the fields of the module's mode in place of the compacted fields, so the header, sum code, truncation and write path are shared by all modes.

Best choice
  Each module has its own sorter, which takes half 0 in ``a + 3`` and half 1 in ``a + 4``. An entry is the 7-bit code and the inverted address, and a masked cell enters as the all-zero entry, which ranks last and reads as the empty field (address 63, code 0). The sorter places entries by rank instead of passing them through compare-and-swap levels, so every stage has one level of compares in its path, followed by a count or a selection.

  - Stage 1 splits the half into three groups of eight and ranks each entry in its group by the count of entries above it.
  - Stage 2 places each group by rank and merges groups 0 and 1 into a sorted 16.
  - Stage 3 merges that list with group 2 and keeps the top 16 of the half.
  - Stage 4 merges the two halves and keeps the top 16, and the result is held in ``a + 8`` and ``a + 9``.

  A merge places each entry of one sorted list at its own position plus the number of entries of the other list ranked above it. The two entries of every compare come from a group or list whose address order is known, so an 8-bit compare of the open flag and the code decides the rank and a tie goes to the lower address. A module takes 384 such compares. The first stage takes its half select from a local flop, set in the cycle after each half 0, because the half select of calibration drives many loads. The last merge is not shared between modules, because a shared merge would need another hold register for module 2. Its saving in area has not been measured.

Super trigger cell
  Each arriving half is reduced per group of four cells to two pair sums of ``calibrated >> 4`` and the index of the largest cell. The pair sums are added in the next cycle and the sum is coded to 8 bits in the cycle after, so every cycle holds one adder or the coding. From then on only the coded 10 bits per group are delayed. The index is taken from all six compares of the group at once, the masks select each pair sum after its adder, and the reduction takes its half select from a local flop, as best choice does. Modules 0 and 1 are loaded in ``a + 6`` and module 2 a cycle later, so each is held exactly in the cycles the packer reads it.

Repeater
  The repeater count advances with every ``aligned.valid``. The raw codes are only on the aligned words in ``a`` and ``a + 1`` and are read by the packer up to ``a + 9``, while three more crossings arrive, so four stages of 336 bits per module hold them. A stage loads only for a sending module in repeater mode. The stages take 4032 flops. In ``make synth-unit`` the flops take about 72 % of the unit's cell area and their load multiplexers most of the rest.

Autoencoder engine
  One engine per module computes the network of the specification (Modes, Autoencoder) in the schedule of the other modes, so its fields are held in ``a + 8`` and ``a + 9`` like theirs. The codes are gated to zero at the input for a masked cell and for a module that is not in the mode.

  ==========  =================================================================================
  Cycle       Step
  ==========  =================================================================================
  ``a + 3``   convolution products of the half-0 cells, with the bias, into the partial sums
  ``a + 4``   products of the half-1 cells added to the partial sums, the 32 convolution sums
  ``a + 5``   activation of inputs 0 to 15, dense products with the bias into the dense sums
  ``a + 6``   activation and products of inputs 16 to 31 added to the dense sums
  ``a + 7``   latent shift, clamp and saturation, latent bits placed by ``W``
  ==========  =================================================================================

  A code wire carries cell ``c`` in half 0 and cell ``c + 24`` in half 1. Each wire has, per filter, as many multipliers as the busier of its two cells has taps, which gives 45 slots a filter and 360 multipliers of 7 by 6 bits. A slot takes its weight through a two-way select on a local half flop and may feed a different output in each half. Each convolution output has one adder, as wide as its busier half (15 products for output 0), which adds the bias in half 0 and the partial sum in half 1. Half 0 has 35 products a filter and half 1 has 40, so 240 of the 360 multipliers work in both cycles and the others in one. Letting a slot choose between two codes would bring the count to 320, at the cost of a 7-bit select on every slot, and we did not take it. The dense layer uses 256 multipliers of 8 by 6 bits, multiplier ``(n, i)`` taking input ``i`` in ``a + 5`` and input ``i + 16`` in ``a + 6``, and one 20-bit register per latent holds the partial sum and then the whole sum.

  The convolution sums load zeros for a crossing outside the mode and hold in ``a + 5`` and ``a + 6``, so the activation is formed from them in both dense cycles. The select bit, ``W`` and the shifts of the crossing are registered in ``a + 4`` and again in ``a + 6`` for the latent step, because the next crossing's settings arrive in ``a + 5``. The engine reads its weights without a register, so they may change only as a second cycle begins, which keeps each layer on one value in both of its cycles. The engine asserts it.

  The top level feeds each engine from the calibration output, the codes of its module with the token's mask bits of the half, select bit, ``W`` and shifts. The fields go to the packer without a register, because the engine holds them in the cycles in which the packer reads modules 0 and 1 and then module 2.

Autoencoder weight set
  One weight set of 728 weights and 24 biases serves the three engines and lives in ``gdk_regfile_ae``, 4752 bits in three copies. Each copy is one ``gdk_tmr_copy`` wrapper over the whole set, voted and written back per bit like every other triplicated register, so the simulators see three wide vectors instead of 752 register instances. A commit goes into a one-entry write slot and is written into all three copies at the end of the next ``tick.first`` cycle, which gives the per-layer rules of the specification. A read of the held register returns the slot. Each of the 752 registers has its own disagreement bit, and the upset count adds them in groups of at most 48 with the other registers, followed by a balanced adder tree, so a disagreement still counts three cycles later.

Shared buffer
-------------

The buffer is a circular FIFO of 32-bit words over 12 banks. Word address ``x`` lives in bank ``x mod 12`` at row ``x / 12``, which gives 32 rows in the default build. Head and tail are kept as bank and row indices that advance with wrap, so no divider is needed. Every word is stored as a 48-bit entry with the 7 check bits of a SECDED code and three copies each of its 2-bit module tag and its start-of-packet bit.

We build the banks from flops. A write group holds up to two packets and 42 consecutive words, which puts up to four words into one bank in one cycle. An SRAM macro would need four write ports for that. Each bank has four write ports, and port ``p`` of bank ``b`` takes word ``k + 12p`` of the group, with ``k = (b - tail bank) mod 12``. Banks below the tail's bank take their words one row further on. The data flops of ``gdk_buffer_bank`` have no reset, because the head and tail say which words are valid.

The packet lengths arrive late in the write cycle, so they only select data that is already in place. Each packet is rotated by the tail's bank from registers, and packet 1 is turned by the length of packet 0 modulo 12 with a one-hot select. The ports of a bank take packet 0 up to the number of its words in that bank and packet 1 after it. That number comes from comparing the length of packet 0 with the group word of each port, which is registered together with the tail. A port is enabled when its word is free at the start of the cycle, from a free-word register kept beside the stored count, and the words behind the group take data that the reader never shows. A write group must therefore fit the words free at the start of its cycle without the words popped in the same cycle. The allocator guarantees this, because it counts a word until the formatter reports it drained, which is after the pop.

The read port returns up to 12 consecutive visible entries from the head, one per bank. The copies of each tag and start bit are voted on the way into the response register, and the response carries the data and check bits as stored. A discard drops all stored words and the write group of that cycle at the end of the cycle, leaves the write address where it is, and the next response reports how many unstarted packets of each module were dropped. An injection does not act on a group that arrives in a discard cycle.

Buffer ECC
~~~~~~~~~~

The code is a Hsiao-style SECDED code over 32 data bits with 7 check bits. Every data column has weight three, so a single error gives an odd syndrome and a double error an even one, and the decoder needs no overall parity bit. The encoders sit on the write side ahead of the rotation, one per word of each of the two packets, so the late packet lengths still only select entries that are already in place. The injection register's flips are applied after that select, at the bank port whose registered group word matches the chosen index, so the mask and the compare come from registers and only the index-against-length term of ``inject_done`` sees the late lengths.

The tags and start bits are not covered by the code, because the formatter forms its read request from them within one cycle (response register, take, pop count back to the buffer) and a syndrome would sit in that loop. They are stored three times and voted once, before the response register, so the loop starts from flops. The buffer also finds the first voted start of the window there, which is where the finish of a packet stops, and it forms the packets of each module left after every possible pop from the registered response, so the pop count only selects among them. Every user takes that one vote: the formatter's take and drained counts, the finish of a packet at a buffer reset, the count of outvoted words and the buffer's counts of popped and dropped packets. An earlier version voted the registered copies in the formatter and again in the buffer, which put the voter into the loop and left it 2.29 ns short of the clock in the netlist of the full design before fan-out repair. Moving the vote alone still left the loop 1.41 ns short, with the first start found and the packet counts subtracted behind the pop count. The finish follows the voted start bits instead of the count in the packet's first word, so a double error in a count cannot make a flush run on. A finished packet can end at the last word of a read window that fills every lane, and the next word then lies outside the response. Each bank therefore has a second read port on the row after the head's, and the buffer reports the voted start bit of the word after the window with the response, or a start where no word follows (DR-31).

The formatter decodes the taken words between the registered response and the output register, with 12 decoders, so the latency is unchanged. A double error leaves as read. Each word is counted once, in the cycle it is popped, and the counts go to the register file with the formatter's other status pulses. A word sits in the read window for several samples at low lane counts, so counting at the read would count it many times.

The status word gives the lane of the first start in its row and the sticky uncorrectable bit. The room for both comes from the row index, which keeps 5 bits. A receiver that lost its framing through a corrupted count regains it at the next status row with a start. The tags and start bits keep the buffer's own framing and the allocator's occupancy right whatever happens to the data, and the allocator asserts that a drain never exceeds a module's occupancy.

Triplicated registers
---------------------

Every writable register is held in three copies. The voted value drives the logic and is written back into all three copies in every cycle, so a single upset is repaired at the next clock edge. The three copies of a bit then have the same clock, reset and next value, and synthesis is free to merge them into one flop and reduce the voter to a wire. The RTL tests and an equivalence check would still pass, but an upset in silicon would stay until software rewrote the register.

We therefore place every copy in its own wrapper (``gdk_tmr_copy``), instantiated with ``keep_hierarchy`` and ``dont_touch``, and hold its flops under ``keep``. Two checks run on the register file synthesized alone at the slow corner with the project constraints, and again on the routed register file.

- ``make tmr-check`` reads the gate-level netlist in Yosys with the cell library and fails unless each triplicated bit has three distinct flops, one per copy, and every net driven inside a copy is read. It also fails on zero flops found and on a bit count other than the one the register map gives. ``make tmr-check-routed`` runs it on the routed netlist.
- ``make tmr-gate`` simulates the same netlist with the PDK cell models. The testbench forces one copy to a flipped value for exactly one rising edge, and checks that the voted value keeps the written value, that the copy is repaired and that ``Upsets`` counts every forced upset once. For ``Mask`` and ``RptPeriod`` it also writes the register in the cycle of the upset and checks that the write wins in all three copies. It reaches the copies by their instance names and needs the wrappers kept as modules. The routed netlist is flat, so ``make tmr-gate-routed`` forces one flop of the upset copy instead.

========================  ===========  =====  ==========
Register group            Registers    Bits   Copy flops
========================  ===========  =====  ==========
Control                   12           69     207
Per module (3 modules)    15           252    756
Gains and thresholds      288          4896   14688
Total                     315          5217   15651
========================  ===========  =====  ==========

In ``make tmr-check`` the register file netlist holds 17,500 flops in 92,257 cells, and all 5217 bits pass the copy check. ``make tmr-gate`` passes 199 checks over 24 forced upsets. Both checks were run against the faults they are meant for, on copies of the netlist or the RTL. With copy 2 of ``RptPeriod`` removed from the netlist and its outputs tied to copy 0, as a merge would leave it, ``tmr-check`` fails on those 8 bits, and with the outputs of one copy left unread it fails on the 8 cells of that copy. With the voter replaced by copy 0 in the RTL, the copy count passes, because the disagreement check still reads all three copies, and ``tmr-gate`` fails 40 of its 199 checks.

The routed register file holds the gains and thresholds of module 0 only (see Gandaki-CONC layout, Units and sizes), so ``tmr-check-routed`` expects 1953 bits: the 69 control bits, the 252 per-module bits and 34 bits for each of 48 cells.

Design decisions
----------------

We took these decisions while building the units.

Aligned crossing counter
  A counter reset with crossings in flight would give those crossings new ids if the packet id were taken from the local counter minus ``D``. The aligner therefore keeps its own aligned crossing counter, the id of the crossing leaving the delay line. It counts up by one during the ``D`` crossings after a counter reset and reaches 0 exactly with the first sender crossing after it. Each reset is tracked on its own and restarts the count at 0, so two resets closer than ``D + 2`` crossings still leave every id right. The new ``D`` of a link reset reaches the counter in the first cycle of the next crossing, so the crossing aligned right after the reset still carries an id of the old ``D``. Packet ids and the crossing-id check both use the counter.

Mismatch counts toward loss of lock
  A lane that slips by a whole word keeps stepping headers, so header checks alone would never drop its lock. The crossing-id check of the crossing aligned in ``n + 1`` runs in the second cycle of crossing ``n``, and a mismatch there counts as a bad event of the words of crossing ``n``, which are judged in the next cycle. Such a lane relocks with its new latency after ``LockBad`` crossings without a link reset.

Status rows and the switch
  Status rows are counted from the chip reset only. A count restarted at every buffer reset would move the row positions under a receiver that keeps its framing. A buffer reset finishes the packet on the wire, and the staged settings take effect at the first status row after it, whose status word carries the new lane count and the ``applied`` flag.

Headroom
  A decision sees the drains four rows late, and the words of module 2 become visible a row after those of modules 0 and 1. A word may wait ``K`` rows once visible, so a truncating module can have ``K + 3`` words that still count in its occupancy. ``H = K + 4`` covers them and the next truncated packet, and the argument is given in Gandaki-CONC interface, Validity and drops. The earlier ``H = K - 1`` left the proof build open to drops. At four lanes with reservations 8 and 0 and both caps at 4, module 1 truncated in every crossing and held three words, and a 3-word packet of module 0 ahead of a status row delayed its word by one row, so its next truncated packet was dropped.

  The allocator's tables hold ``T`` and ``H`` per lane count. An elaboration check fails if ``H`` or ``T`` outgrows the table width or ``P - E * H`` the signed width at the largest register values. A simulation assertion checks that no packet is dropped while ``C[m] >= H`` for every enabled module and ``sum(R[m]) + E * H <= T`` hold at the lane count in use.

Gains and thresholds
  Calibration reads the gains in ``a`` and ``a + 1`` and the selector samples all thresholds in ``a + 3``. A threshold commit therefore applies one crossing earlier than a gain commit of the same cycle. The register file holds a gain or threshold commit until a cycle without ``tick.first``, so no crossing sees two values.

Error flag across a buffer reset
  The allocator clears a module's pending error flag when it grants the packet that carries it, but a buffer reset can still discard that packet. The allocator therefore counts the packets granted to the module from the flagged one on, up to a saturating limit above the buffer's depth. It counts them from its registered response, which keeps the count off the grant chain. The formatter passes on the buffer's count of dropped packets per module, and when a discard drops at least the counted number, the flagged packet was among them and the flag is pending again. Once the flagged packet has started, the count is larger than the number of the module's packets that any later discard can find, so a count left over from an earlier reset never sets the flag. No decision is taken during the flush, and every discard is reported by the cycle after it, before the first grant of the new settings could add to the count, which the allocator asserts.

Staged settings
  ``ConfigError`` is computed from the staged enables, reservations, caps and lane count, and a read returns the staged value. Software can therefore check a setting before the buffer reset that applies it.
