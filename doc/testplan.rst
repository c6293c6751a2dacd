Test plan
=========

Every unit has its own testbench, the whole chip is tested at its pins by two top-level testbenches, and the synthesized and routed netlists are tested and proved equivalent to the RTL. Every run is self-checking on a fixed seed, prints ``TEST PASSED: <name> checks=<n>`` when it passes and fails on any mismatch, on an assertion or on its cycle watchdog. ``make test`` runs every line of every ``tests.txt`` under ``dv/``, ``make targets`` runs ``dv/top/targets.txt``, and the netlist targets are listed under `Netlist tests`_.

Unit tests
----------

=====================  ==============================  ========================================================================
Testbench              Runs                            What it covers
=====================  ==============================  ========================================================================
``gdk_timing``         commands, invalid, phase, wrap  every command, all 256 words against an independent decoder, off-phase
                                                       and missing strobes, counter and orbit resets, bunch wrap into the orbit
``gdk_i2c_target``     one per rate                    writes, bursts, reads with repeated start, wrong address, bus errors,
                                                       spikes shorter than the filter, an access in the first cycle after reset
``gdk_regfile``        reset to midreset               every register class, staging and apply, commit and latch rules, status
                                                       and counters, config errors in both builds, forced upsets, a cycle-level
                                                       model of the map, the autoencoder registers with the weight output,
                                                       the cycle in which its write slot takes a commit, and an upset of two
                                                       registers in one copy of the weight set
``gdk_aligner``        lock to cpair                   lane model with latency, skew, bit slips, repeated words, corrupted
                                                       headers and missing words, lock and loss, delay range, counter reset in
                                                       flight, whole-word slip relock, link reset, snapshot, pairs of counter
                                                       resets 1 to ``D + 1`` crossings apart
``gdk_calib``          sweep, gaps                     all 128 codes with all 4096 gains against the full-width definition,
                                                       saturation, module sums
``gdk_select``         edges, masks, random            a cell at and one below its threshold, masks, counts 0 to 48, sums,
                                                       the autoencoder select bit and width of each module
``gdk_compact``        random masks                    compaction of random, empty, full, alternating and single-bit masks
``gdk_packer``         random, full                    every packet word against an independent packet builder, truncated
                                                       packets, error flags, write-group timing, autoencoder packets of every
                                                       ``W`` among the other modes, full and truncated, with random bits past
                                                       the count that the packer must clear
``gdk_bufpath``        sizes to flag_discard           allocator, buffer and formatter against a row-exact model, every
                                                       profile, lane counts, invalid settings, buffer resets in mid-packet,
                                                       writes under traffic, the proof build, single and double injections
                                                       against the model's code, a finish that ends at the last word of a
                                                       full read window, the error flag of a drop across a buffer reset
                                                       placed in every cycle from the grant to the read
``gdk_ecc``            extremes to syndromes           the SECDED decoder against a code written from the specification's
                                                       column table: every single flip of the 39 code bits corrected, all
                                                       741 pairs detected, over extreme and random data, every triple of
                                                       eight words, and all 128 syndromes
``gdk_ae``             random to weights               one autoencoder engine against the network model of the testbench:
                                                       random weights, biases, shifts, ``W`` and masks over back-to-back
                                                       crossings and gaps, all codes 127 with every weight +31 and then -32,
                                                       all codes 0, all cells masked, each shift at 0 and at its maximum,
                                                       ``W`` of 1 and 8, both ends of both saturations, the largest biases,
                                                       the worked example of the specification, a reset in mid-traffic, and
                                                       weight sets changed at second cycles with crossings in flight
=====================  ==============================  ========================================================================

Top-level testbench
-------------------

The top-level testbench drives the pins of ``gdk_conc`` and checks every output row against a reference model written from the interface specification and the unit notes, without the RTL. It is class-based SystemVerilog and builds in the simulator and in Verilator 5.052. The top module is ``tb_top`` in ``dv/top/tb_top.sv``, the classes are in the package ``gdk_tb_pkg`` under ``dv/tb/``, and the file lists are ``dv/top/tb_top_default.f`` and ``dv/top/tb_top_minimal.f``.

Testbench
~~~~~~~~~

Each run follows the same sequence. The chip is reset, the settings are written over I2C while no strobe is sent, so nothing is processed yet. The first strobe then fixes the phase, and a counter reset, a buffer reset and a link reset bring the senders, the staged settings and the reference latency into force. After the lanes have locked we wait for quiet crossings and start the comparison at a chosen crossing.

The parts of the testbench are:

- A crossing generator with the profiles quiet, Poisson (set mean of kept cells per module), burst, hot channel, saturated, flip (0 and 48 kept cells on alternate crossings) and threshold edge. A cell is kept or dropped by choosing its code against the lowest code that reaches its threshold with its gain. Two more profiles serve the fixed-length modes: ties (codes ``0x48`` and ``0x49`` on half the cells, so equal codes meet at every best-choice rank) and top (codes ``0x70`` to ``0x7F``, half of them ``0x7F``).
- A fast-command driver that sends one strobe per crossing. On request it sends an off-phase strobe with a command word, leaves a strobe out, or sends a word that is not of the form ``{code, ~code}``.
- One lane model per input lane with a latency of 0 to 7 crossings at the pins, either phase, a bit slip, a corrupted header in a chosen crossing, and a repeated word that moves the lane one whole word later. The reference latency is set to the largest pin latency, which gives the slowest lane a delay of 0.
- The I2C controller model, which writes and reads registers at the pin address. Bulk configuration runs the bus at 16 low and 8 high cycles, which is faster than any standard rate but inside the pin timing of the target, and the ``identity`` test runs it at the fast-mode plus rate.
- A collector that reassembles packets from the output rows. It counts rows from the chip reset, takes every row whose number is a multiple of 8 as a status row, checks its sync pattern, count field and index, and skips its slot 0. It skips idle words where a packet can start and frames each packet by its count alone.
- A reference model that builds the packet of every enabled module of every crossing bit for bit, from the codes, gains, thresholds and masks, in the mode that the crossing carries.
- An allocator model that decides the fate of every packet (full, truncated, dropped, flushed or discarded) and models the output rows, see `Allocator checking`_.
- A scoreboard that compares the packets in order, so exactly one packet per enabled module per crossing in crossing order is checked, with nothing lost or duplicated.

Allocator checking
^^^^^^^^^^^^^^^^^^

The allocator model (``gdk_tb_allocator``) decides every aligned crossing from the chip reset on, by the decision rule and the decision timing of the specification, and it models every output row. Nothing it uses is read from the output, apart from the exceptions listed below.

- The crossing aligned in local crossing ``k`` has the row ``r = k + 4``, and it carries the sender crossing ``r - D - 6``. ``D`` is 4 after a chip reset, and a link reset that acts in crossing ``y`` applies the new ``D`` to the crossings aligned from crossing ``y + 2`` on, the first of them in row ``y + 6``. The crossing aligned in ``y + 1`` still carries a sender crossing of the old ``D``. A sender crossing that a raised ``D`` aligns twice is modelled twice, each time with the settings and repeater count of its own aligned cycle. Before the senders start, the aligned crossings carry zero cells.
- The grant start is 0 for row 6, the crossing aligned in crossing 2. It advances with every decided crossing and is set back to 0 for the first crossing after a switch. Flushed crossings leave it alone.
- Row ``i`` carries ``L`` words, or ``L - 1`` behind the status word when ``i`` is a multiple of 8. The packets of modules 0 and 1 of row ``r`` are visible from row ``r`` and the packet of module 2 from row ``r + 1``. A packet starts only where it is visible and then runs to its end.
- The decision of row ``r`` sees every earlier decision and the words drained by rows up to ``r - 4``.
- A buffer reset sent in crossing ``y`` makes row ``y`` the reset row ``B``. The packet on the output at ``B`` finishes, the others are discarded, and the switch row ``S`` is the first status row after ``B`` and after the last word of that packet. Rows ``B + 2`` to ``S + 2`` are flushed, rows after ``S`` use the new lane count, and the decisions from ``S + 3`` on use the staged settings with an empty buffer. The model takes the staged settings as they stand when the reset is sent, so the tests never write them between a reset and its switch row.
- A drop owes the error flag to the module's next written packet, and a discarded packet that carried it passes it on.

The scoreboard takes the packets at the output in order and gives each to the model, which names its row, module and sender crossing. The outcome of every packet must equal the model's, before the comparison starts as well, and the run stops at the first mismatch, which is reported with the crossing, the module, the grant start, the occupancies and the limits. The row in which each packet starts must equal the model's row, and every switch row must equal the model's switch row. A packet that the model drops must be missing, which under a valid configuration is an error in itself. With every decision the model also checks that it holds at most ``T`` words and no enabled module more than ``R[m] + C[m]``.

Where a packet's length cannot be known ahead, its crossing is decided once the output has shown the length of every packet of the crossing. The lengths come from the packets themselves (the count of a truncated packet gives the full length), and the outcomes are then checked against the rule with those lengths. Nothing else is taken from the output.

Remaining tolerances
^^^^^^^^^^^^^^^^^^^^

- The lengths of a crossing come from the output when a lane event window or a link reset covers it, when it falls in the window of a gain, threshold or mode change and the old and new settings give different lengths, when settings are written under traffic, or when its lanes may not be locked yet and the length depends on that. The crossing in which a lane becomes usable again is left to the aligner, and the crossing that first sees a written gain or threshold is known only to within the window.
- Around a lane event and a link reset, the packets of the affected modules are checked by crossing id and framing only, for the same reason.
- Around a change of gains, thresholds or masks under traffic, each packet must match either the old or the new settings. Mode changes are exact (see `Mode settings of a crossing`_).
- When the model could not follow the packets before a buffer reset, because their lengths were never seen (they were discarded), it takes the switch row from the status word with ``applied`` set and starts again from there. This happens only when settings are written under traffic before the reset, as in ``reset_chip``.
- While a buffer reset is under way, until the first decision after the switch, status rows are not compared with the active ``OutLanes`` value and the staged configuration error.

Status rows and counters
^^^^^^^^^^^^^^^^^^^^^^^^

Every status word must carry the sync pattern, the count 62 and the index ``row / 8``. While the comparison runs, its lane count must be the active ``OutLanes`` value as written and its configuration error must follow the staged settings. The overflow bit must stay clear under a valid configuration, and the unlocked bit where no lane event has happened.

At the end of a run the traffic goes quiet for 80 crossings, and every crossing older than 72 crossings must have left. Where no packet left the comparison since the chip reset, the module counters are then read over I2C. ``Truncations[m]`` must equal the truncated packets seen, ``Drops[m]`` must be 0, and ``Packets[m]`` must lie between the full packets seen before and after its read.

Mode settings of a crossing
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The mode, ``N`` and ``k`` of each crossing are decided exactly, with no window. The testbench watches ``i2c_sda_low`` and counts the cycles in which the target releases it. In a write transfer the target releases SDA once after each ACK, so the release after the ACK of data byte ``b`` is the ``4 + b``-th of the transfer, and its cycle is the commit cycle ``t`` of that byte. A crossing takes every ``Mode``, ``BcCount`` and ``RptPeriod`` write with ``t + 2`` at or before its aligned cycle, the first cycle of crossing ``n + D + 2``. A ``RefLatency`` write with ``t`` before the first cycle of a crossing in which a link reset acts sets ``D`` for the crossings aligned from the second crossing after that one.

The bus model runs an even number of cycles per bit, so every commit of one run would fall in the same cycle of a crossing. The mode tests therefore start each write after a random 0 or 1 cycle, and commits land in both cycles.

The repeater count ``c`` is kept by the testbench over the aligned crossings, one per crossing from the phase-fixing strobe on. It is 0 for the crossing aligned in crossing 2 and for every crossing whose aligned crossing counter restarts at 0 by rule 1 of the specification, the first sender crossing after each counter reset. Otherwise it is ``c + 1``, or 0 when ``c + 1`` is at least ``k``, which also covers a ``k`` lowered below the running count.

A mode whose bit is clear in the build configuration packs as threshold mode. The tests read ``Build`` and compare it with the build configuration.

Fixed-length packets keep their size when the traffic goes quiet, so the buffer would stay full through the end of a run and the truncation counter would move while it is read. Each mode test therefore brings the chip up in threshold mode, writes its modes once the comparison has started, and returns every module to threshold mode before the final quiet crossings.

Aligner model
^^^^^^^^^^^^^

Most tests leave the crossings around a lane event or a link reset to the tolerances above. The ``repeater_link``, ``counter_pair``, ``relock_exact`` and ``count_link`` tests switch on a model of the aligner, written from the specification, and compare those crossings exactly too. The model searches all 32 offsets and locks at the lowest one that reaches ``LockGood``, and a used lane gives the cells of the word it delays. Every lane word arrives whole in these tests, so the model does not check that ``w2`` was received.

The model follows the buffer ECC from the specification. It numbers the words of every write group, finds the group and word that an armed injection hits from the commit cycle of ``EccInject`` at the pins, keeps the write address of every buffered word (groups that arrive while the buffer discards leave it where it is), and predicts the data of every word that leaves, the start lane and uncorrectable bit of every status row, ``EccCorrected``, ``EccUncorrectable`` and ``Status`` bit 5. The collector frames the output as a receiver does, by the count of each first word, and applies the re-framing rule of the specification at every status row. The packets that a receiver loses between a corrupted count and the re-framing row are the ones the model predicts, and every packet after that row is compared. Every top-level test ends by reading both counters and ``Status`` bit 5 against the model.

- The lanes take the new ``D`` in the crossing ``y`` in which a link reset acts. The aligned crossings take it from the crossing aligned in ``y + 2``, so the one aligned in ``y + 1`` keeps the sender crossing and the counter of the old ``D``.
- The aligned crossing counter follows the three rules of the specification crossing by crossing, each with the ``D`` of its own aligned crossing. Every counter reset is thus followed on its own, also where a link reset changes ``D`` while the counter counts up.
- A searching lane counts the words in a row whose header steps by one. When the count reaches ``LockGood`` on the words of crossing ``x``, the lane locks, takes ``λ`` from the local id of ``x`` and the header, and is used from the crossing aligned in ``x + 3 + d``. After a link reset in ``y`` the search starts with the words of ``y``.
- A locked lane judges the words of crossing ``n`` in crossing ``n + 1``. They add one bad event when their header neither steps by one nor is the 0 of crossing ``y + λ`` after a counter reset in ``y``, and one more for a mismatch of the lane in the crossing aligned in ``n + 1``. When the count reaches ``LockBad`` the lane loses lock on the words of ``n``. It is still checked in the crossing aligned in ``n + 1``, is unused from ``n + 2`` on and searches again from the words of ``n + 1``.
- A lane is used in an aligned crossing when it is locked, its delayed words were judged good while it was locked, and their header equals the counter in bits 3:0. A lane whose header differs is unused and counts one mismatch.

Where the specification leaves a point open, the model takes it as follows:

- Between its lock on the words of ``x`` and the crossing aligned in ``x + 3 + d`` a lane is not checked, so it cannot mismatch there. Its delayed words in those crossings were judged by the search, not by the locked lane.
- A link reset in crossing ``y`` takes the place of the judgement of the words of ``y - 1``, so those words add no bad event and no loss of lock is counted in ``y``.
- A lane whose delay is out of range is never checked, so it has no mismatch. It can still lose lock on its headers, which is not counted.

The model counts the mismatches and the lanes that lose lock, and the tests compare them with ``XidMismatch``, ``LockLoss[m]`` and ``Relock[m]``.

Running
~~~~~~~

Every line of ``dv/top/tests.txt`` is one run, ``tb_top <seed> +TEST=<name> [+plusargs]``, from the repository root with ``dv/top/tb_top_default.f`` or ``dv/top/tb_top_minimal.f``. A run prints ``TEST PASSED: <name> checks=<n>`` and ends, or fails with ``$error`` or ``$fatal``. A watchdog ends any run after 4,000,000 cycles. The plusarg ``+CROSSINGS=<n>`` sets the length of the main traffic phase (600 crossings by default). Runs marked ``random-init`` start ``gdk_conc`` from a random initial state, and the runs after the ``filelist`` line use the minimal build.

The target runs and the long design-review runs are listed in ``dv/top/targets.txt``. Each target prints one line ``TARGET <name> value=<v> limit=<l> PASS|FAIL``.

A run takes 10 to 20 seconds on an idle core, most of it in the I2C configuration. Saturated traffic simulates at about 1.8 seconds per 1,000 crossings and light traffic at about 0.5 seconds. All of ``tests.txt`` takes 3 to 5 minutes on 8 cores, and all of ``targets.txt`` about one minute.

Tests
~~~~~

=====================  ==========================================================================  ===============================
Test                   What it covers                                                              Finding or requirement
=====================  ==========================================================================  ===============================
``identity``           I2C at the fast-mode plus rate, chip id, revision, read back of a           I2C target, unmapped addresses
                       reservation and a threshold, a write to an unmapped address is
                       acknowledged and ignored
``profiles``           Quiet, Poisson, burst, hot channel and saturated traffic at 12 lanes        Packet format, allocator rule
``lanes``              Poisson and burst traffic at the lane count given by ``+LANES`` (3 to 13),  Lane counts, DR-2
                       3 and 13 flagged as invalid
``threshold_edge``     Every cell at its threshold or one code below, random gains and             Cell exactly at its threshold
                       thresholds
``gain_extremes``      Gains of 0, 0xFFF and unity, thresholds of 0 and full scale, saturation     Gains of zero and full scale
                       of the calibrated value
``masks``              Partial-module masks under Poisson and saturated traffic                    Masks, module sum
``flip``               Module 0 at 48 cells every crossing while module 1 flips between 0 and 48   Corner case of the requirements
``cell_write``         Single gains and thresholds rewritten under traffic, each crossing sees     Concurrent write and use
                       either the old or the new value
``relock_burst``       A lane repeats a word in the middle of a burst and relocks                  Lane relock in a burst
``slip_word``          A lane one whole word late, a lane slipped by 7 bits, a corrupted header,   Relock without a link reset
                       a missing word
``latency_spread``     Pin latencies 0 to 7 over all 36 lanes with both phases, ``D`` = 7, so      DR-3, crossing order
                       every delay from 0 to 7 is used
``lane_range``         One lane out of delay range (``d`` = 8): its cells are zero, its module     Delay range, error flag
                       carries the error flag, ``LaneLock`` and the status word show it
``reset_counter``      Counter reset with the buffer full, I2C read right after it                 Counter reset in flight
``reset_link``         Link reset under traffic, I2C read right after it                           Reset alone in mid-traffic
``reset_buffer``       Buffer reset with saturated traffic at 4 lanes, I2C read right after it     Reset alone in mid-traffic
``reset_chip``         Chip reset in mid-traffic, register read and new bring-up right after it    Reset alone in mid-traffic
``dr1_invalid``        Reservations 128/128/128 raise the configuration error                      DR-1
``dr1_valid``          Largest valid equal reservations and caps of ``H`` (91 and 37 at 12         DR-1
                       lanes) with three saturated modules, no drop and no overflow status
``headroom_behind``    Module 2 at reservation 0 and cap ``H`` behind modules 0 and 1 saturated    DR-17
                       with caps equal to the pool, at every valid lane count from 4 to 12, no
                       drop while module 2 truncates in every crossing
``dr2``                4 lanes with three saturated modules, 2 lanes with one module, 3 lanes      DR-2
                       with three modules and 1 lane with one module flagged invalid
``dr4``                Buffer resets while long packets are on 4 lanes                             DR-4, DR-7
``dr5``                Enables, reservations, caps and lane count written under saturated          DR-5
                       traffic, applied only at the switch
``dr8``                Reference latency written under traffic, applied at the next link reset,    DR-8
                       latency two cycles longer after it
``dr10``               Off-phase strobes carrying commands, missing strobes and invalid words,     DR-10
                       phase and fast-command error counters
``buffer_switch``      Buffer reset with a new lane count, status rows keep their places and the   Second review, buffer reset
                       switch row carries ``applied`` and the new count
``reset_status_row``   Buffer resets sent so that the reset row is a status row, with an empty     Buffer reset
                       buffer and under saturated traffic, at 12 and 4 lanes. The switch row is
                       the next status row after it.
``snapshot``           Orbit reset, then three snapshots under traffic, lane words, crossing id    Fast commands, snapshot
                       and bunch of each read back over I2C
``config_errors``      Each cause of ``ConfigError`` in turn (cap below ``H``, reservations over    Configuration error status
                       the limit, lane counts 0 and 13, ``N`` of 0 and 17, ``k`` of 0, and in
                       the minimal build a mode that is not built), register and status word
``mode_each``          Each module steps through all four modes under Poisson traffic, starting    Modes, per module
                       with best choice, super trigger cell and repeater on modules 0, 1 and 2,
                       and with ``+DEAD=1`` a lane of module 0 out of delay range. In the first
                       half of each of the first three rounds one module is also in the
                       autoencoder mode with a sparse random weight set and a random ``W``
``mode_mixed``         Best choice on modules 0 and 2 with threshold on module 1 in one crossing,  Modes, per module
                       then the other mixes, with a partial mask
``mode_best_choice``   ``N`` from ``+N`` (1, 7, 16, and 0 and 20 flagged in ``ConfigError``),      Best choice, ``N`` clamp
                       ties at unity gain in the ties and top profiles, a module with five
                       unmasked cells and a module masked whole, Poisson and saturated traffic
``mode_super_cell``    Full-scale gains and top codes for 20-bit group sums, gains of 0, random    Super trigger cell, DR-16
                       gains and masks, a group masked whole
``mode_repeater``      ``k`` from ``+K`` (0, 1, 2, 3 and 255), two then three modules repeating,   Repeater count and codes
                       a counter reset in mid-run, and with ``+DEAD=1`` a lane out of delay range
                       whose codes are zero and whose packets carry the error flag
``mode_change``        Mode, ``N`` and ``k`` rewritten seven times under saturated traffic on      DR-9
                       every module, ``k`` lowered from 200 to 3 with the count well above 3, the
                       collector framing by the count alone
``mode_truncation``    Every module saturated in best choice (``N`` = 16), super trigger cell,     Truncation in every mode
                       repeater (``k`` = 1) and a mix, each mode truncated on every module, the
                       allocator decisions checked, at 12 lanes and at ``+LANES=4``
``mode_buffer_reset``  Four buffer resets as 8-, 12- and 6-word packets of three modes are on      DR-4, DR-9
                       4 lanes, with a mode change between two of them
``mode_invalid``       Reservations of 128 on every module with best choice, super trigger cell    DR-1, drops
                       and repeater saturated, drops predicted by the rule, the error flag after
                       them, ``Drops[m]`` and the overflow status
``mode_spread``        Pin latencies 0 to 7 over all 36 lanes with both phases and ``D`` = 7,      Modes, DR-3
                       three different modes, then a mode change under saturated traffic
``mode_cell_write``    Gains and masks rewritten under traffic in best-choice and super trigger    Concurrent write and use
                       cell mode, each crossing sees either the old or the new value
``mode_minimal``       In the minimal build, modes 1, 2 and 3 give threshold packets and raise     Modes not built
                       ``ConfigError`` bit 2, ``Status`` bit 0 and the status word flag
``upsets``             Twelve one-bit upsets in a gain, a threshold, the active enables and a      Forced upset under traffic
                       mask, in every copy position, under Poisson traffic. ``Upsets`` counts
                       12 and the registers read back as written.
``repeater_link``      Modules 0 and 2 in repeater mode with ``k`` from ``+K`` (1, 3 and 255)      Link reset that changes ``D``,
                       while link resets move ``D`` from 4 to 6, 2 and 7, then a counter reset.    repeater count
                       Every packet is compared, the relock included, and the crossing aligned
                       right after each link reset carries the id of the old ``D``. The count of
                       every repeater packet must follow the aligned crossings since the
                       restart, and the crossing ids must step back or skip by each change of
                       ``D``.
``counter_pair``       Two counter resets 1 to ``D + 1`` crossings apart under Poisson and under   Two counter resets closer than
                       saturated traffic, ``D`` of 4 or 6 (``+REFLAT``), ``LockBad`` of 4 or 8     ``D + 2``
                       (``+LOCKBAD``). Every packet is compared and must carry the id of its
                       sender crossing, 0 for the first sender crossing after each reset, and no
                       error flag. The aligner model must find no mismatch and no loss of lock,
                       and ``XidMismatch``, ``LockLoss[m]`` and ``Relock[m]`` must follow it.
``relock_exact``       The ``relock_burst`` case with the aligner model and ``LockBad`` of 2, so   Lane relock in a burst
                       every packet of module 0 is compared through the loss of lock and the
                       relock, together with ``LockLoss[0]`` and ``Relock[0]``.
``ecc_single``         One flipped entry bit in every field (data, check bits, each copy of the    DR-27, buffer ECC
                       tag and the start bit) under Poisson and saturated traffic, at 12 lanes
                       and at 1 lane, corrected or outvoted and counted once
``ecc_header``         Two flipped count bits of a first word under saturated 12-lane traffic.     DR-26
                       The word leaves as stored, the collector re-frames at the next status
                       row with a start, and every later packet is compared. After the random
                       rounds one corruption is aimed so that the longer count ends in a
                       status row where another packet starts, which forces a re-framing
``ecc_field``          Double errors in a field word and in the last word of a 21-word packet      DR-29
``ecc_armed_idle``     Injection armed before traffic and while no module is enabled               DR-29
``ecc_reset_armed``    A hit group discarded by a buffer reset, an injection armed during the      DR-29
                       flush, which hits the first group after the switch, and one armed before
                       the group of module 2 that the discard drops as it arrives
``ecc_disabled``       Module 0 disabled, so the packet of module 1 starts its group at word 0     DR-29
``ecc_same_cycle``     A write of ``EccInject`` committed in the cycle the injection acts wins     DR-29
``ecc_reset_count``    Buffer reset while the finishing packet has a corrupted count, at 12 and    DR-30
                       1 lanes. The finish follows the start bits and the switch row is as
                       specified
``ecc_flip``           Forced single-bit flips of buffer entries that hold words not yet sent,     DR-27
                       at 12 and 1 lanes, with the model computing each word's address
``ecc_counters``       ``EccCorrected``, ``EccUncorrectable`` and ``Status`` bit 5 at 1 lane,      DR-30
                       where a word waits in the read window for many rows, and the clear of
                       ``Status`` bit 5
``flag_reset``         A module drops under invalid settings (one lane, or a cap below ``H`` at    DR-32
                       12 lanes), its next packet takes the error flag, and a buffer reset
                       ``+AFTER`` rows after the drop discards it in flight, one or two rows
                       after its write, or behind other words. The first packet of the module
                       after the switch must carry the flag, at 1 and 12 lanes, in threshold
                       and best-choice mode, and with module 2 alone, whose flagged group
                       arrives while the buffer discards. Each of the four rounds of a run must
                       discard the flagged packet and carry the flag on
``ae_profiles``        All three modules in the autoencoder mode at ``W = 4`` with random sparse   Autoencoder mode, packet and
                       weights over Poisson, burst and saturated traffic. No packet may be         latency
                       truncated, the latency must stay within 16 cycles, and some latent must
                       reach ``2^W - 1``
``ae_truncation``      All three modules in the mode at ``W`` of 6 or 8 after repeater packets     Autoencoder packets truncated
                       have filled the buffer, so the allocator truncates. Every decision is       by the allocator rule
                       checked by the allocator model and a truncated autoencoder packet must be
                       seen
``ae_switch``          ``AeSelect``, ``AeWidth`` and ``Mode`` written under traffic one byte at a  Mode switched per module and
                       time, each crossing taking every byte by its commit cycle, a module in the  per crossing, apply rules
                       mode next to each of the other modes, every ``W`` from 1 to 8, ``W`` of 0
                       and 12 with ``ConfigError`` bit 6, and a convolution and a dense weight
                       rewritten under traffic with the per-layer rule
``ae_minimal``         The minimal build with select bits set gives threshold packets and          Mode not built
                       ``ConfigError`` bit 2, and the weight registers read 0. The default build
                       runs the same steps as a cross-check
``ae_example``         The worked example of the specification on module 0, checked by the model   Worked example
                       and against the word 0 that the specification gives
``ae_writes``          Every setting of the mode written under traffic, one commit in the first    Apply and commit rules of the
                       and one in the second cycle of a crossing: a convolution weight and bias,   mode, writes in both cycles
                       a dense weight and bias, both shifts, ``AeWidth`` and ``AeSelect``. Module
                       0 sees the same codes every crossing, each write must change its packets,
                       and the crossing that first takes each value must be the one that the
                       rules give, the crossing before it still the old one
``ae_extremes``        Weights and biases at their ends, both shifts at 0 and ``W`` of 8 and 1,    Activation and latent clamps,
                       over saturated, quiet and Poisson modules. Each phase must clamp the first  ``W`` at both ends
                       activation at 0 and 255 and the latent at 0 and ``2^W - 1``, with no
                       packet truncated
``ae_upsets``          One copy each of a convolution weight and bias and a dense weight and bias  Forced upset in a triplicated
                       flipped at different times under traffic, each chosen so that the flipped   register while traffic runs,
                       value would change the latest packets. No packet may change, ``Upsets``     weight set
                       must count exactly one per flip, and the registers must read back the
                       written values
``ae_resets``          All three modules in the mode at ``W = 4`` through a counter, a link and a  Resets under traffic in the
                       buffer reset under traffic, each with an I2C START in the crossing where    mode, access right after each
                       it acts, with the aligner modelled exactly. Weights, settings and command
                       counts must be unchanged. Then a chip reset with the strobe and the START
                       in the first cycle after it, every setting and weight at its reset value,
                       threshold packets, and the mode written up again
``ae_isolation``       Module 2 in the mode at ``W = 4`` inside a reservation of 120 words while   Isolation of a module in the
                       modules 0 and 1 send 48 cells every crossing. Module 2 must see no          mode
                       truncation, and modules 0 and 1 must be truncated
``count_link``         Link resets that raise and lower ``D`` between ``+LOW`` and ``+HIGH`` act   Link reset that changes ``D``
                       in the first, a middle and the last crossing of the count-up after a        during the count-up after a
                       counter reset, under Poisson or burst traffic (``+BURST``). The pairs are   counter reset
                       3 and 7, 4 and 6, 5 and 7, 3 and 5, and 7 and 11, with pin latencies from
                       ``+LOW`` - 3 to ``+LOW``, ``LockGood`` of 3 and ``LockBad`` of 2 in one
                       run each. The lanes search during the counter reset, so they lock only
                       once it is 16 crossings old. Every packet is compared, the crossing ids
                       are checked once more by the rule for this case, and ``LaneLock``,
                       ``XidMismatch`` and ``LockLoss[m]`` must follow the aligner model.
=====================  ==========================================================================  ===============================

Targets
~~~~~~~

=========================  ==========================================================================  ===================
Test                       Run                                                                         Limit
=========================  ==========================================================================  ===================
``target_truncation``      Poisson mean of 4 kept cells per module, 12 lanes, default buffer,          under 0.1 %
                           100,000 crossings
``target_fairness``        Three modules at 48 cells, largest valid equal reservations (91/91/91),     within 2 %
                           10,000 crossings
``target_isolation``       Modules 0 and 1 saturated, module 2 inside its reservation of 120 words,    no truncation
                           10,000 crossings
``target_isolation_edge``  Modules 0 and 1 saturated with caps equal to the pool, module 2 brought     no truncation,
                           exactly to its reservation, at 12 lanes and at the fewest lanes that        edge reached
                           leave three modules a reservation (4), 10,000 crossings each
``target_latency``         Lanes at pin latency 2 with ``D`` = 2 (delay 0), light traffic, then        16 cycles empty,
                           saturated traffic until the buffer holds ``T - E * H`` words                80 cycles full
``target_latency_modes``   The same in the mode given by ``+MODE`` (1 to 3). First module 0 alone in   16 cycles empty,
                           the mode (``N`` = 16, or ``k`` = 2 so that every second crossing sends),    80 cycles full
                           then every module in the mode with ``k`` = 1 under saturated traffic
``target_latency_ae``      The same with module 0 in the autoencoder mode at ``W = 4``, then every     16 cycles empty,
                           module in the mode at ``W = 8`` under saturated traffic                     80 cycles full
=========================  ==========================================================================  ===================

In ``target_isolation_edge`` module 2 has a reservation of 64 words at 12 lanes and 8 at 4 lanes, and modules 0 and 1 share the rest of ``T - 3H``. Its lanes send one crossing late, and once a crossing has been generated its codes for module 2 are set from the allocator model. The packet is the longest (up to 21 words) that keeps ``o[2] + w <= R[2]`` at its own decision and, with one-word packets after it, at every later decision whose drains the model can already see. The run fails on any truncation of module 2 and when no decision reached ``o[2] + w = R[2]``. ``tests.txt`` runs it over 2,000 crossings at both lane counts.

The same file holds the long runs that the design review asks for: ``dr1_valid`` and ``dr2`` at 4 lanes with three modules and at 2 lanes with one module, each over 10,000 crossings.

Cover points
~~~~~~~~~~~~

Each run prints one line ``COVER <name> <hits>`` per cover point it hit. Over the runs of ``tests.txt`` every point below must be hit.

==========================================  ==========================================================
Cover point                                 Hit when
==========================================  ==========================================================
``profile_<name>``                          A module's crossing is generated in that profile
``lane_count_<L>``                          A status word carries lane count ``L`` (1 to 13)
``module_<m>_full``, ``_truncated``         A full or truncated packet of module ``m`` matches
``module_<m>_dropped``                      A packet of module ``m`` is missing under invalid settings
``module_<m>_reservation_edge``             A full packet brings module ``m`` exactly to its reservation
``error_flag_after_drop``                   A packet without a lane error carries the error flag
``error_flag_rearmed_by_discard``           A buffer reset discards a packet that carried the flag
                                            of a drop, and the flag is pending again
``error_flag_rearmed_group_not_written``    The same for a write group that arrives while the buffer
                                            discards
``truncation_grant_start_<s>``              A truncation decided in a crossing whose grant starts at
                                            module ``s``
``status_row_inside_packet``                A status row falls inside a packet
``status_row_inside_21_word_packet``        The same, inside a packet of 48 cells
``idle_at_packet_start``                    An idle word fills a slot
``switch_row_applied``                      A status word carries ``applied``
``lane_latency_<λ>_phase_<p>``              A lane sends at latency ``λ`` (0 to 7) in phase ``p``
``lane_word_repeated``                      A lane repeats a word
``lane_bit_slip``                           A lane sends with a bit slip
``header_corrupted``                        A lane sends a corrupted header
``command_<code>``                          A fast command other than idle is sent
``command_invalid``                         A word that is not ``{code, ~code}`` is sent
``strobe_off_phase``, ``strobe_missing``     A strobe is sent in phase 1 or left out
``cell_at_threshold``                       A cell is sent at its threshold or one code below
``gain_zero``, ``gain_full_scale``          A nonzero code meets a gain of 0 or 0xFFF
``calibrated_saturated``                    A calibrated value saturates at ``2^22 - 1``
``cell_masked``                             A nonzero code meets a masked cell
``mode_<mode>_module_<m>``                  A packet of module ``m`` is modelled in that mode, one of
                                            ``threshold``, ``best_choice``, ``super_cell``,
                                            ``repeater`` and ``autoencoder``
``ae_width_<W>``                            An autoencoder packet is modelled at ``W`` (1 to 8)
``ae_next_to_<mode>``                       An autoencoder packet and a packet of that mode belong to
                                            one crossing
``ae_select_switched``                      ``AeSelect`` changes under traffic
``ae_weight_commit``                        A weight or bias commit is modelled
``ae_latent_nonzero``, ``_full_scale``      A latent is nonzero, or at ``2^W - 1``
``ae_activation_clamp_zero``, ``_top``      A first activation is clamped at 0 or at 255
``ae_latent_clamp_zero``, ``_top``          A latent is clamped at 0 or at ``2^W - 1``
``ae_latent_clamp_top_w1``, ``_w8``         A latent is clamped at ``2^W - 1`` with ``W`` of 1 or 8
``ae_commit_<kind>_phase_<p>``              A write of that kind commits in cycle ``p`` of a crossing
                                            under traffic and changes the packets in the crossing
                                            that the rules give, for ``conv_weight``, ``conv_bias``,
                                            ``dense_weight``, ``dense_bias``, ``shift1``, ``shift2``,
                                            ``width`` and ``select``
``ae_upset_<kind>``                         A copy of a weight or bias of that kind is flipped under
                                            traffic and outvoted
``ae_<reset>_reset``                        A counter, link, buffer or chip reset acts with a module in
                                            the mode
``ae_isolation_reserved``                   A module in the mode inside its reservation sees no
                                            truncation next to two saturated modules
``best_choice_tie_at_n``                    The first cell left out of a best-choice packet has the
                                            code of the last one chosen
``best_choice_empty_field``                 A best-choice field carries address 63 for want of cells
``best_choice_zero_code_chosen``            An unmasked cell of code 0 fills a best-choice field
``super_cell_sum_5bit_exponent``            A group sum is ``2^18`` or more, beyond a 4-bit exponent
``repeater_sending``, ``_not_sending``      A repeater packet has ``c`` of 0 or another count
``repeater_period_below_count``             A crossing's ``k`` is below ``c + 1`` of the crossing before
``truncated_<mode>``                        A truncated packet is seen in a non-threshold mode
``inject_ecc_<field>``                      An injection flips one bit of that field (``data_bit``,
                                            ``check_bit``, ``tag_copy_<c>``, ``start_copy_<c>``), or
                                            two code bits (``two_bits``)
``inject_module_<m>``                       An injection hits a word of module ``m``
``inject_last_word_of_21``                  An injection hits the last word of a 21-word packet
``inject_armed_without_traffic``            An injection is armed while no module sends
``inject_armed_during_flush``               An injection is armed while the buffer discards after a
                                            buffer reset
``inject_module_0_disabled``                An injection acts while module 0 is disabled
``inject_clear_and_write_same_cycle``       A write of ``EccInject`` commits in the cycle the
                                            injection acts
``inject_armed_read_back``                  ``EccInject`` is read back while armed
``flip_ecc_<field>``                        A forced flip of a buffer entry bit of that field
``ecc_flipped_packet_checked``              A packet holding a flipped word is compared
``ecc_count_corrupted``                     A double error changes the count of a first word
``receiver_reframed``                       The collector re-frames at the start lane of a status row
``receiver_packets_lost``                   A packet is lost to the receiver before such a re-framing
``buffer_reset_corrupted_count``            A buffer reset finishes a packet with a corrupted count
``status_start_lane_set``                   A status word carries a start lane other than 0
``status_word_uncorrectable``               A status word carries the uncorrectable flag
``ecc_<kind>_counter_nonzero``              ``EccCorrected`` or ``EccUncorrectable`` reads nonzero
``status_uncorrectable_<set|cleared>``      ``Status`` bit 5 reads set, or clear after its clear
==========================================  ==========================================================

Autoencoder engine timing
-------------------------

One engine was synthesized alone at the slow corner (1.08 V, 125 C) with the project's constraints, ``make synth-unit UNIT=gdk_ae UNIT_FILES=rtl/gdk_ae.f``, before the rest of the mode was built. Every input of the unit has the chip-pin budget of 3.75 ns, so the weights are budgeted as if they came from the pins. The engine has 160,051 cells, 1,700 flops and 1.60 mm\ :sup:`2` of cell area. The slacks below are in ns at 12.5 ns, per group of registers that ends an engine cycle. The layout estimate and the netlist as written come from that target. The placed figure comes from a placement with buffering and sizing by the router's timing repair at the utilization of the unit layouts, run by hand outside the make targets, so it is a guide until the engine is laid out by ``make pnr``.

=====================================  ===========  ===============  ========  ================================
Registers                              Cycle        Layout estimate  Netlist   Placed and repaired
=====================================  ===========  ===============  ========  ================================
Partial convolution sums               ``a + 3``    +0.115           -1.399    +0.591
Convolution sums                       ``a + 4``    +0.122           -1.411    +0.582
Dense sums (partial and whole)         ``a + 5``,   +0.124           -2.164    +0.528
                                       ``a + 6``
Latent fields                          ``a + 7``    not taken        +3.974    +2.438
=====================================  ===========  ===============  ========  ================================

Synthesis trades spare time for area, so its slack sits close to zero at any clock. The margin was therefore found by hand, building with a copy of the constraints at a shorter period and timing the result at 12.5 ns. Built for 11.5 ns the engine misses its own period by 0.07 ns in the layout estimate, so the margin is about 0.9 ns. With the repair asked for a margin of 1 ns, the placed engine keeps +1.17 ns at 12.5 ns for 14 % more area. The paths that miss in the netlist as written start at the weight and code ports with their 3.75 ns budget and at the two local half flops, which drive thousands of selects before fan-out repair. The fallback schedule, with the whole dense layer in ``a + 6`` on 512 multipliers, was measured on probes of one latent and gave no better slack for nearly twice the area, so the schedule of the architecture note is kept.

Register and reset tests
------------------------

The register testbench (``dv/regs/tb_regs.sv``) drives the whole chip at its pins. It reaches the registers through the I2C controller model at fast-mode plus, sends a fast-command strobe in every second cycle, and feeds the 36 lanes from clean senders with a latency of 0 to 3 crossings and a random phase each. Its own crossing model counts crossing id, bunch and orbit from the phase-fixing strobe and the commands sent, and every expected value comes from that model or from the register map. An output monitor frames every row, checks that rows come every second cycle, that every eighth row is a status row with sync ``0xBC``, count 62 and a running index, and that lanes at or above ``L`` carry the idle word.

Live values (``Xid``, ``Bunch``, ``Orbit``) are latched at an instant that the pins only show to within the synchronizer delay, so we accept the value of any crossing from two before to one after the acknowledge of the read address. Every other check is exact.

=============================  ==================================================================================
Test                           What it covers
=============================  ==================================================================================
``reset_values``               Identification and build bits, every control register, reservations, caps, masks, gains and thresholds of cells 0, 47, 48 and 143, status, counters and snapshot at reset, unmapped addresses read as zero and ignore writes, phase bit once strobes run
``write_read``                 Every control register class written and read back, bits above a register's width, commit of cap, mask and threshold on the highest byte, unmapped writes between the bytes of a threshold, values after a chip reset, threshold and gain commits seen in the packet counts, staged enables, lane count and reservations read back at once and applied at the status row after a buffer reset
``config_error``               Reservations of 128, caps of 31 and 32 on one module at every lane count from 2 to 12, lane counts 0 to 15 with three modules, lane counts 0 and 13 to 15 with caps and reservations that only the limits of 1 and 12 lanes flag, one module at two lanes around ``T``, best-choice count and repeater period out of range, modes not built, several causes at once, and the status word flag, all against our own ``T`` and ``H``
``first_cycle_after_reset``    No acknowledge and no output row in reset, then an I2C write and the phase-fixing strobe in the first cycle out of reset, then a counter, orbit, link and buffer reset, each followed by an I2C write in the first cycle of the crossing where it acts and a snapshot in that crossing, a staged lane count that misses one switch and takes the next, and packet framing after the switches
``counters_and_snapshot``      Live crossing id, bunch and orbit after counter and orbit resets and across an orbit wrap, a bunch read latched across a counter reset, counter and orbit resets in the last bunch of an orbit, ``Packets`` growing by one a crossing, fast-command errors for seven invalid words, phase errors for missing and off-phase strobes whose words are not executed, sticky status bit clearing, packet framing under off-phase strobes, all 36 snapshot words with the snapshot bunch, orbit and crossing id, and a module with neither reservation nor cap whose drops set the overflow bit and status word flag, count in ``Drops`` and flag its next packet
``forced_upset``               Three single-bit upsets of one copy of a triplicated register under traffic (best-choice count, a gain, a mask, a threshold, active enables, a staged cap, active lane count or mode), the upset counter advancing by one each time, every register reading its written value, and three packets per crossing with consecutive crossing ids throughout
``ecc_inject``                 ``EccInject`` reset value, every field written and read back, the bits above the fields, an upset of one copy outvoted and counted in ``Upsets``, a reset in mid-traffic with an access in the first cycle after it, and an injection with a word index of 42 or more that stays armed under traffic, in both builds
``ecc_status``                 ``EccCorrected``, ``EccUncorrectable`` and ``Status`` bit 5 from forced error counts of the formatter, the W1C clear, and the uncorrectable bit of the next status word
``autoencoder``                Reset values of ``AeSelect``, ``AeWidth`` and both shifts, read back with the bits above each field, a weight and a bias at each end of each array and their unmapped neighbours, writes before the first strobe and while crossings run, ``ConfigError`` bits 2 and 6, and in the minimal build every weight and bias address unmapped
``lane_lock_status``           All 36 lanes locked after traffic starts, one quiet lane losing lock and relocking, the lock-lost status bit, the status word unlocked flag, every lane dropping at a link reset, a reference latency that takes effect only at the next link reset and puts every lane out of range, and the per-module relock and lock-loss counters
=============================  ==================================================================================

The runs are listed in ``dv/regs/tests.txt``. The default build runs every test, the minimal build runs ``reset_values``, ``write_read``, ``config_error``, ``ecc_inject`` and ``autoencoder``, and the ``reset_values`` and ``first_cycle_after_reset`` runs also start once from a random initial state.

Netlist tests
-------------

The netlist tests run outside CI, on netlists that synthesis and layout leave under ``build/``. Each one fails when its netlist is missing. They run in the simulator with the PDK cell models and ``-nospecify``, in four states and from x, or in Yosys and the equivalence checker.

=========================  ==========================================  ====================================================
Target                     Netlist                                     Check
=========================  ==========================================  ====================================================
``tmr-check``              register file synthesized alone             three distinct flops for every triplicated bit
``tmr-check-routed``       routed register file                        the same
``tmr-gate``               register file synthesized alone             forced upsets are outvoted, repaired and counted
``tmr-gate-routed``        routed register file                        the same, one flop per target
``gate-top``               default build, ``make synth``               one top-level run checked by the reference model
``gate-modes``             default build, ``make synth``               every mode on every module, checked by the model
``gate-reset``             default build, ``make synth``               a chip reset under traffic, checked by the model
``gate-ecc``               default build, ``make synth``               single and double errors injected into buffer words
                                                                       at one lane, checked by the model
``gate-xstart``            default build, ``make synth``               known outputs after a reset from x
``gate-compare``           default build, ``make synth``, and the RTL  output rows and packet decisions the same as the RTL's
``gate-top-minimal``       minimal build, ``make synth-minimal``       one top-level run checked by the reference model
``gate-modes-minimal``     minimal build, ``make synth-minimal``       build register and modes that are not built
``gate-xstart-minimal``    minimal build, ``make synth-minimal``       known outputs after a reset from x
``pnr-equivalence``        routed netlist of every laid-out unit       equivalence with the unit's RTL
``pnr-equivalence-synth``  synthesized netlist of every laid-out unit  the same
=========================  ==========================================  ====================================================

The routed register file is ``build/pnr/regfile/final.v`` (``TMR_ROUTED``). ``GATE_NETLIST`` names another netlist for the targets of the default build, and ``GATE_MINIMAL_NETLIST`` one for those of the minimal build. ``make pnr`` synthesizes both builds and runs all eight top-level netlist targets after the layouts.

Copy count
~~~~~~~~~~

``syn/tmr_check.tcl`` runs in Yosys. It reads the netlist with the cell library as black boxes and flattens it. A flop is a library cell with a ``CLK`` input and a ``Q`` output, and a copy flop is one whose path holds ``g_copy[<c>].u_copy``. Its register and bit are the path without that level, with the ``/`` of a routed netlist read as ``.``. The check fails unless it finds the number of bits that the register map gives at the size of the netlist (``TMR_BITS`` and ``TMR_ROUTED_BITS``, counted in the architecture note), each held by exactly one flop of copy 0, 1 and 2, and unless every net driven by a cell inside a copy has a reader. A bit that resets to one is stored inverted, with an inverter on each side of its flop inside the copy, so the read check covers every cell of the copy and not only the flops.

The copy count does not look at the voter. A voter that passes one copy through still reads the other two copies in the disagreement check, so the copy count passes it, and ``tmr-gate`` is the check that finds it.

Gate-level upsets
~~~~~~~~~~~~~~~~~

``dv/gate/tb_gdk_tmr_gate.sv`` is described with the triplicated registers in the architecture note. The routed register file is flat, so its copies have no ports. With ``GDK_FLAT_NETLIST`` the testbench upsets one flop of each target (gain 5 bit 3, gain 30 bit 11, threshold 47 bit 9, threshold 0 bit 21, mask 1 bit 40 and ``RptPeriod`` bit 0) by forcing its ``Q`` pin to the complement for one rising edge. The cells lie in module 0, because the routed register file holds the gains and thresholds of that module only. Bits that reset to one are stored inverted, so the flop is compared with the same flop of another copy rather than with the register value. The voted value, the repair and the upset counter are checked as in the hierarchical netlist.

Top-level netlist tests
~~~~~~~~~~~~~~~~~~~~~~~

The netlist of ``gdk_conc`` and the cell models replace the RTL in ``tb_top``, and the reference model checks every row as in the RTL runs. The file list ``dv/gate/tb_top_netlist.f`` sets ``GDK_NETLIST``, which drops the configuration parameter that the netlist does not have and the forced upsets that name RTL flops. A test that asks for an upset fails in that build. ``dv/gate/tb_top_netlist_minimal.f`` adds ``GDK_BUILD_MINIMAL``, so the testbench and the model take the configuration of the minimal build.

- ``gate-top`` runs seed 2 with ``+TEST=profiles +CROSSINGS=200``. It brings the chip up over I2C and sends 40 crossings each of quiet, Poisson, burst, hot-channel and saturated traffic, all in threshold mode.
- ``gate-top-minimal`` runs the same test and seed on the netlist of the minimal build.
- ``gate-modes-minimal`` runs seed 88 with ``+TEST=mode_minimal`` on the netlist of the minimal build. It reads the build register, asks for the three modes that are not built, and checks the configuration error and the threshold packets that replace them under Poisson and saturated traffic.
- ``gate-modes`` runs seed 71 with ``+TEST=mode_each`` and its default of 600 crossings, on 12 output lanes with Poisson traffic of mean 8 on every module. Modules 0, 1 and 2 start in best-choice (N of 6), super-trigger-cell and repeater mode (k of 3), so the first round has three different modes in one crossing. Each of the four rounds of 150 crossings moves every module one mode on, with N of 7, 10 and 13, until every module has run in every mode. In the first half of each of the first three rounds module 1, 2 and then 0 is also in the autoencoder mode, so the mode meets each of the other four in one crossing. The test fails unless the model expected a packet of each mode from each module, an autoencoder packet next to each other mode and a nonzero latent.
- ``gate-ecc`` runs seed 175 with ``+TEST=ecc_counters +LANES=1 +ENABLE=1``: twelve injections into word 0 of a write group at one lane, eight of one entry bit and four of two code bits that keep the packet's length, with every output word, ``EccCorrected``, ``EccUncorrectable`` and ``Status`` bit 5 checked against the model.
- ``gate-reset`` runs seed 18 with ``+TEST=reset_chip +CROSSINGS=200``. After 60 crossings of saturated traffic ``rst_n`` falls with packets in the buffer and on the output lanes. While it is low the strobe and the lanes are idle, no row may leave and the I2C target must not acknowledge a read. The strobe, the lanes and I2C start again in the first cycle after the reset. The first accesses read the chip id and a threshold at its reset value, and the phase error counter must be 0. The chip is then configured again and runs 200 crossings of Poisson traffic.
- ``gate-compare`` runs seed 92 with ``+TEST=mode_buffer_reset`` and its default of 600 crossings twice, first on the RTL with the command line of ``make test`` and then on the netlist. It fails unless both runs pass and their records are identical. ``GATE_COMPARE_TEST``, ``GATE_COMPARE_SEED`` and ``GATE_COMPARE_ARGS`` set another run. Note that the two runs must take the same plusargs. At ``+CROSSINGS=200`` the last Poisson phase of this test is 400 crossings shorter, which leaves 400 fewer packets of each module and other full and truncated counts, while the rows before the drain are the same as at 600.

With ``+RECORD=<file>`` the testbench writes one line for every output row, with its cycle and its twelve words in four states, and one for every packet decision, with its module, crossing and fate. The record is taken where the testbench samples, so a netlist run that shows its rows a cycle early or late, or an x in any word, fails the comparison even where the model passes both runs. ``+PINS=<file>`` writes every pin of ``gdk_conc`` at each falling edge, where the RTL and the cell models have both settled, and a ``diff`` of two such files gives the first cycle in which two runs part. Both are off by default.

``mode_buffer_reset`` runs the three optional modes together with buffer resets, but on 4 output lanes its fixed-length packets keep the buffer full and nearly every packet is truncated. A fault planted in the repeater codes and one in the super-trigger-cell indices both passed it on the RTL, while ``mode_each`` failed on both. The modes and the reset therefore run as two tests. The counter and link resets are not run on a netlist, and the buffer resets run only in ``gate-compare``.

Start from x
~~~~~~~~~~~~

``dv/gate/tb_gdk_xstart.sv`` drives every input of ``gdk_conc`` to a known value and holds ``rst_n`` low from time zero, with no random initial state. At every falling edge of the 4 reset cycles and the 6 cycles after them, ``out_strobe`` and ``i2c_sda_low`` must be 0. The testbench then sends a strobe with the idle command in the first cycle of each of 40 crossings. ``out_strobe`` must be 1 in the first cycle of every crossing from crossing 2 on and 0 in every other cycle, every bit of ``out_word`` must be known in both cycles of those crossings, and every eighth row must carry a status word with sync ``0xBC``, count 62 and its index. The testbench also passes on the RTL.

The first check falls after the first rising edge in reset. A flop that has lost its reset but loads a known value from ``D`` in that cycle therefore passes this test, as the ``out_strobe`` flop did in a faulty copy of the minimal netlist. ``gate-reset`` found the same fault in the default netlist, because the flop still sent a row after ``rst_n`` fell in mid-traffic.

Equivalence of the laid-out units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Layout takes the chip unit by unit. Each line of ``syn/layout/units.txt`` names a unit, its top module and its file list, and layout leaves the synthesized netlist, the routed netlist and the stage files of synthesis in ``build/pnr/<unit>/``. For every unit ``pnr-equivalence`` writes a reference of the unit's RTL from the same file list, so at the size that was laid out, and proves the routed netlist equal to it in two steps. The routed netlist is first proved equal to the unit's synthesized netlist without hints, and the synthesized netlist is then proved equal to the reference with the stage files as hints, because the router buffers, resizes and renames the gates that the hints name. In the one-step proof of the routed autoencoder engine against its RTL, 1094 of 5230 compare points were still open after an hour, with none found different. ``pnr-equivalence-synth`` runs the second step alone, and ``EQ_UNITS`` picks units by name.

- The one clock is ``clk``, and the registers are compared freely, not one to one, because synthesis may merge or copy them.
- Every power-up state of the netlist must act as some power-up state of the RTL.
- Where the reference holds x, from a read past the end of an array or from the way synthesis writes a branch that assigns nothing, the x is taken as a don't-care, and the result line says so.
- The routed netlists hold no fill cells. Fill, decap and antenna cells are library cells without logic, and a netlist of the timing unit with such cells added was proved as well.
- Each unit has a wall-clock budget of ``EQ_BUDGET`` seconds (3600). A missing netlist or stage folder, a reference that cannot be written, a difference and a run that ends without an answer all fail.

Checks of the checks
~~~~~~~~~~~~~~~~~~~~

Each check was run once on a faulty copy of its netlist, or of the RTL for the voter, under ``build/``, and each failed. None of these faults is kept in the repository.

=======================  ================================================================  ==================================
Check                    Fault in the copy                                                 Result
=======================  ================================================================  ==================================
``tmr-check``            copy 2 of ``RptPeriod`` removed, its outputs tied to copy 0       fails on 8 bits
``tmr-check``            the outputs of copy 1 of ``RptPeriod`` left unread                fails on 8 cells of the copy
``tmr-gate``             the voter of every register replaced by copy 0 in the RTL         fails 40 of 199 checks
``tmr-gate-routed``      one upset flop no longer refreshed (its ``D`` tied to its ``Q``)  fails 9 of 199 checks
``gate-top``             bit 5 of ``out_word`` inverted                                    fails in row 0
``gate-top-minimal``     bit 5 of ``out_word`` inverted                                    fails in row 0
``gate-modes``           bit 5 of the first code stage of the module 0 repeater held at    fails on the first repeater packet
                         its value (its ``D`` tied to its ``Q``)                           of module 0 that is compared
``gate-reset``           the ``out_strobe`` flop without reset, its ``D`` kept             fails on a row sent in reset
``gate-xstart``          the ``out_strobe`` flop without reset, holding its value          fails in the first reset cycle
``gate-compare``         bit 0 of lane 11 of ``out_word`` without reset, holding its x     both runs pass, the records differ
                                                                                           from row 0
``gate-xstart-minimal``  the ``out_strobe`` flop without reset, holding its value          fails in the first reset cycle
``pnr-equivalence``      one NAND2 of the timing unit replaced by a NOR2, one-step proof   not equivalent (exit 1)
``pnr-equivalence``      one NAND2 of the routed autoencoder engine replaced by a NOR2     not equivalent in the first step
                                                                                           (exit 1 after 16 s)
=======================  ================================================================  ==================================

Results
~~~~~~~

Each figure below was taken with the make target named in it, on the shared machine with other jobs running, so the run times are rough. The autoencoder engine was laid out for the first time and its routed netlist proved with the two-step proof (``make pnr-ae``, ``make pnr-equivalence EQ_UNITS=ae``). The register file was laid out again on the current RTL and its routed netlist proved in two steps, and its copy count and upset test are from that layout. The aligner, the selector and the packer were laid out again for the autoencoder mode, and the allocator, the buffer and the formatter for the fix of the buffer path, and their routed netlists were proved with the one-step proof of the time. The other units' figures come from the last layout run of every unit, and their RTL has not changed since. The netlist tests, ``tmr-check``, ``tmr-gate`` and ``reset-timing`` ran on the netlists of ``make synth``, ``make synth-minimal`` and the register file synthesized alone of the current RTL, three targets at a time, and the run times of the netlist tests are those of the simulation.

=========================  ======================================================  ==============
Target                     Result                                                  Run time
=========================  ======================================================  ==============
``tmr-check``              9985 of 9985 bits held by three distinct flops          23 s
``tmr-gate``               passed, 199 checks over 24 upsets                       (in the above)
``tmr-check-routed``       6721 of 6721 bits held by three distinct flops          12 s
``tmr-gate-routed``        passed, 199 checks over 24 upsets                       (in the above)
``gate-top``               passed, 58,251 checks                                   40 s
``gate-modes``             passed, 136,008 checks, about 1,080 autoencoder         1 min 13 s
                           packets a module
``gate-reset``             passed, 338,534 checks                                  3 min 50 s
``gate-ecc``               passed, 81,918 checks                                   1 min 31 s
``gate-xstart``            passed, 171 checks                                      3 s
``gate-compare``           9,403 rows and 28,093 decisions identical               10 s and 46 s
``gate-top-minimal``       passed, 58,251 checks                                   12 s
``gate-modes-minimal``     passed, 109,305 checks                                  18 s
``gate-xstart-minimal``    passed, 171 checks                                      2 s
``reset-timing``           both builds, recovery and removal of the synchronized   3 min 24 s a
                           reset positive at both corners                          build
``pnr-equivalence``        14 of 14 routed units equivalent, the autoencoder       41 s, and 8 min
                           engine and the register file in two steps and the       for the engine
                           others in one step
``pnr-equivalence-synth``  14 of 14 synthesized units equivalent, the engine on    5 min, and 2 min
                           its own layout and the others at the last full run,     for the engine
                           not run again for the changed units
=========================  ======================================================  ==============

==================  ========  ======  ===========  ============
Unit                Laid out  Routed  Synthesized  x of the RTL
==================  ========  ======  ===========  ============
timing              whole     1 s     1 s          none
I2C target          whole     0 s     0 s          don't-care
register file       1 module  34 s    26 s         none
aligner             1 module  12 s    14 s         none
calibration         whole     13 s    15 s         none
selector            whole     14 s    5 s          none
best choice         whole     27 s    53 s         don't-care
super trigger cell  whole     4 s     16 s         none
repeater            whole     2 s     9 s          none
packer              whole     26 s    58 s         don't-care
allocator           whole     3 s     not run      don't-care
buffer              96 words  36 s    not run      none
output formatter    whole     2 s     not run      don't-care
autoencoder engine  whole     507 s   112 s        none
==================  ========  ======  ===========  ============

The time of each unit is the time of its proof in the equivalence checker. Every proof ended with exit 0. The routed autoencoder engine took 4 s against its synthesized netlist and 503 s from there to the RTL, on a loaded machine. The routed register file took 8 s against its synthesized netlist and 26 s from there to the RTL. The allocator, the buffer and the formatter were proved on their layouts of the current RTL, and their synthesized netlists were not proved again. The x of the formatter comes from the assertion code only (the check of the decoder's inputs, which synthesis reads as unknown), which drives no register and no output.

Error flag at a buffer reset
----------------------------

A drop leaves the module's error flag pending, and a packet that is discarded or dropped again leaves it pending (Gandaki-CONC interface, Packets). The release RTL cleared the pending flag when it granted the packet that carried it, so a buffer reset that discarded that packet lost the flag. Seeds 9101 and 9102 of ``ecc_reset_armed`` at one lane with module 0 alone found it. The unit model of the buffer path made the same mistake as the design, so no unit test failed. The model now keeps the flag pending for every discarded packet that carried it, written from the specification.

Each new run was made on a copy of the release RTL with the same testbench and on the fixed RTL.

==================================================  ==============================================  ========
Runs                                                Release RTL                                     Fixed
==================================================  ==============================================  ========
``top/ecc_reset_armed``, seeds 9101 and 9102        fail, the first packet after the switch row     pass
                                                    has the flag clear
``top/flag_reset``, runs 190 to 200 and 202         fail in the same way                            pass
``top/flag_reset``, run 201                         pass, the flagged group of module 2 is written  pass
                                                    onto an empty buffer a crossing before the
                                                    reset row, which the release handled
``gdk_bufpath/flag_discard``, runs 1 to 4           fail in every case that discards the flagged    pass
                                                    packet (24, 24, 16 and 23 cases), pass in the
                                                    case that sends it
``gdk_bufpath/invalid``, runs 1 and 2               fail                                            pass
Formal cover ``c_flag_rearmed``                     not reached within 24 steps                     step 22
Formal task ``flag``                                counterexample at step 22 when run to 23        22 cycles
                                                    cycles
==================================================  ==============================================  ========

The ``flag_discard`` runs place the buffer reset in row ``g + 2 + d`` for a grant in crossing ``g``, for every ``d`` from the cycle of the allocation response up to the row that would carry the packet's first word, and once more a row later, where the packet is sent with its flag. They run at 1 lane (modules 0 and 2) and at 12 lanes (modules 1 and 2). Each case checks that the drop happened, that the model and the design both granted the packet with the flag, that no drop came between, and that the module's first packet after the switch carries the flag exactly when its packet was discarded.

Formal proofs
-------------

The allocator, the shared buffer and the output formatter are proved together in the proof build (two modules, 16 words, 8 banks, 8 output lanes, packets of at most 6 words). The harness ``dv/formal/gdk_bufpath_formal.sv`` wires them as the top level does and adds a packer stand-in that requests, takes the response and writes the granted packets. The properties sit in the checker ``dv/formal/gdk_bufpath_check.sv``. Each is written once as the single expression that the proof reads and once as an implication for the simulator, and the checker runs in every buffer-path unit test and every top-level test of both builds. ``make formal`` runs the bounded tasks, the cover task and the decoder task ``ecc`` of ``dv/formal/gdk_bufpath.sby`` in one SymbiYosys call, side by side, and ``make mutants-eqy`` beside them. A task named in ``FORMAL_TASKS`` that the file does not define fails the target.

Everything else is a free input: the settings at reset and at every switch (invalid ones included), buffer resets, requests, kept counts, every packet word, the status-word inputs, and the choice of the watched word. The assumptions are these:

=================================================================  ============================================
Assumption                                                         Allowed by
=================================================================  ============================================
A crossing is two cycles and the strobe marks its first cycle.     Crossings and counters
The phase after reset is free.
A buffer reset acts in the first cycle of a crossing.              Fast commands
The active settings change only at the buffer switch.              Allocation, When a write applies
At most one request per crossing, in its first cycle, and the      Decision timing, and the architecture note,
granted packets are written in the cycle after the response.       Interfaces between units
A kept count is 0 to 12, the cells of a proof-build module, so     Packets
a packet has 1 to 6 words.
The active configuration is valid (task ``nodrop`` only).          Validity and drops
=================================================================  ============================================

The watched word is the usual device for order and integrity. The solver picks one written word, the checker counts the words ahead of it, and the word must be popped at exactly that place with its module tag and start bit, and appear at the matching lane of the next output row, behind the status word in a status row. A word of a packet whose earlier words have left must leave in the next row that has a free lane. A buffer reset that discards the word ends the watch.

Results
~~~~~~~

=================================================  ====================  ==================  ========
Property                                           Task                  Result              Engine
=================================================  ====================  ==================  ========
1. Buffered words within the depth and ``T``,      ``safety_bounded``    bounded, 12 cycles  bmc3
   writes within the free words
2. No module over ``R[m] + C[m]``, decided or      ``safety_bounded``    bounded, 12 cycles  bmc3
   buffered
3. Exact occupancy: ``o[m]`` equals the buffered   ``safety_bounded``    bounded, 12 cycles  bmc3
   words plus those granted but not written and
   those popped but not yet reported, and each
   drain report equals the words popped
4. Isolation: a module with ``o[m] + w <= R[m]``   ``safety_bounded``    bounded, 12 cycles  bmc3
   is written in full while ``sum(R[m]) <= T``
1 to 4, unbounded                                  ``safety``            undecided, known    smtbmc
1 to 4, unbounded                                  ``safety_pdr``        not closed, 600 s   pdr
1 to 4, unbounded, without the invariants          ``safety_pdr_plain``  not closed, 600 s   pdr
5. Order and integrity of the watched word         ``order``             bounded, 11 cycles  bitwuzla
6. Progress: a written word leaves by the          ``progress``          bounded, 12 cycles  bmc3
   ``K``-th row counted from its visibility row
7. No drop under a valid configuration             ``nodrop``            bounded, 14 cycles  bmc3
8. Error flag: a grant carries the flag exactly    ``flag``              bounded, 22 cycles  yices
   when a drop owes it, and a discard of the
   packet that carried it owes it again
1 to 4, to 30 cycles                               ``safety_deep``       14 cycles, 3600 s   bitwuzla
5, to 30 cycles                                    ``order_deep``        14 cycles, 3600 s   bitwuzla
6, to 30 cycles                                    ``progress_deep``     17 cycles, 3600 s   bitwuzla
7, to 30 cycles                                    ``nodrop_deep``       22 cycles, 3600 s   bitwuzla
5, unbounded                                       ``order_pdr``         not closed, 600 s   pdr
6, unbounded                                       ``progress_pdr``      not closed, 600 s   pdr
7, unbounded                                       ``nodrop_pdr``        not closed, 600 s   pdr
=================================================  ====================  ==================  ========

A bounded result holds for every trace of that many cycles from reset, with the phase, settings and traffic free, so it covers a few crossings. The cover task shows that the decided words reach ``T`` within that depth. The bounded tasks are ``safety_bounded``, ``order``, ``progress`` and ``nodrop``. ``order`` runs on smtbmc with bitwuzla and the other three on ABC's ``bmc3``. With the decoders on the watched word's data path ``bmc3`` took 416 s on ``order`` on a lightly loaded machine (65 s before the ECC) and ran past its limit of 1200 s under load, where bitwuzla took 232 s. ``safety_bounded`` stays on ``bmc3``, which is faster for it. The depths are those that finish within a few minutes each on a loaded machine. Order at 11 cycles sees the first words leave but no status row after reset other than row 0.

Property 8 follows the error flag of each module from a drop to the packet that carries it. The checker owes the flag from a drop, follows the first packet granted while it is owed by the count of words ahead of it, and owes the flag again when a buffer reset discards that packet before its first word leaves, in the buffer or as a write group that arrives while the buffer discards. At every grant the error flag of the response must equal the owed flag. The checker takes no discard count from the design. Task ``flag`` checks it to 22 cycles with zero data words and without the units' own assertions, which the other tasks check and which took most of the solver time. The first grant that can follow a discard comes at step 22, and that step did not close within 12 minutes with yices, so the bounded proof stops one step short of a re-armed flag. The cover task reaches the re-armed flag carried (``c_flag_rearmed``) at step 22. On a copy of the release RTL the cover is not reached within 24 steps and task ``flag`` at 23 cycles fails at step 22: module 1 drops under caps of 0, its truncated packet is granted with the flag in the crossing of a buffer reset and discarded, and its next grant carries no flag.

Task ``safety`` tries to prove properties 1 to 4 unbounded by k-induction at depth 3 (smtbmc with yices). The harness adds strengthening invariants for it: the request pipeline and the packer, the active limits against the settings, the formatter rows against the checker's own row count, the buffer pointers and stored count, the module tags and the packet chain of the buffered words from the head (every start followed by exactly its length), the registered read response against the words at the head, the pool use ``U <= max(0, P)``, the words in flight within ``T`` and within ``R[m] + C[m]``, and nothing held by a disabled module. The base case passes. The induction step had not finished after 25 minutes with yices or 20 minutes with boolector, so the task is listed in ``dv/formal/known.txt`` and reported as known. No counterexample was found by any task. The no-drop property also needs the history of the headroom argument (the words that still count after a module's last full packet), which no invariant captures yet, so its induction was not tried beyond a first step that failed on a state no trace reaches.

The tasks ending in ``_pdr`` try the same properties unbounded with ABC's property-directed reachability (``abc pdr`` in prove mode), each with a limit of 600 seconds. Task ``safety_pdr`` keeps the strengthening invariants as assertions, so PDR has to prove them too, and ``safety_pdr_plain`` leaves them out. The other three follow no invariants, as their bounded tasks do. Every one of the five tasks reached its limit without a result (601 to 602 seconds each, run three at a time on the same machine), and none found a counterexample. ABC works on every assertion separately, and its log shows some of them closing before the limit (11 of 34 in ``safety_pdr``, 7 of 19 in ``safety_pdr_plain``, 3 of 5 in ``progress_pdr``, 3 of 7 in ``order_pdr`` and 3 of 6 in ``nodrop_pdr``). Those are the buffer's own assertions, four of the invariants (the request pipeline, the stage, the counts and the pending words), the drain reports of property 3 and the exact occupancy of module index 2. The limits, the caps, the exact occupancy of modules 0 and 1, isolation, order, progress and no-drop stayed open. SymbiYosys gives no result for a task that times out, so we count none of them as proved. The tasks that did not close are listed in ``dv/formal/known.txt`` and reported as known.

The tasks ending in ``_deep`` run the bounded properties to 30 cycles from reset, several wraps of the 16-word buffer, with smtbmc and bitwuzla and a limit of 3600 seconds each. They use the same harness, property bits and settings as the bounded tasks of CI. None reached 30 cycles. Run four at a time for an hour at low priority on a machine loaded to 11 to 63 processes, they held to 14, 14, 17 and 22 cycles, and each later step took about twice the time of the one before (step 13 of ``order_deep`` alone took 582 CPU seconds). Before the deep runs, each engine was given 540 seconds on property 5 at depth 30: ``abc bmc3`` (also after ``dc2`` and after ``dc2; scorr``) and smtbmc with bitwuzla reached 11 cycles, smtbmc with yices and ``btormc`` 10, and smtbmc with boolector 9, and the time of a step doubled from step 9 on with every engine. The deep tasks are listed in ``dv/formal/known.txt`` and run in ``make formal-deep``, outside CI.

Task ``safety`` and the PDR tasks run in ``make formal-pdr``, which CI does not run, because each of them runs to its limit of 600 seconds without closing. ``make formal`` runs the bounded tasks and the cover task. Their run times are given in `CI run time`_.

The proof harness of the buffer path runs with the ECC in place. A stand-in for the injection register arms single flips of one copy of a tag or start bit (entry bits 39 to 47), which the voting must absorb, so every property above also holds with such upsets. The data bits are never flipped in the proofs, and the checker compares the stored data of the watched word directly.

Task ``ecc`` proves the SECDED decoder for all 2^32 data words, with one immediate assertion per case: a clean word gives no event, each of the 39 single flips of the code bits is corrected to the original data, and each of the 741 pairs is flagged uncorrectable with the data as stored. Its harness has its own encoder written from the specification's column table and a free flip pattern. The harness holds no state, so a bounded check of depth 1 covers every input. It runs on smtbmc with bitwuzla and took 7 s on a lightly loaded machine. A decoder copy with any of four planted one-line faults (no correction, a wrong check-bit rule, one data bit never corrected, a pair missed) fails it.

The cover statements show that each antecedent is reached. Task ``cover`` runs them from reset to a depth of 24 cycles with any settings.

===========================  ===============================================================  ==========
Cover statement              Reached state                                                    Result
===========================  ===============================================================  ==========
``c_limit_reached``          the decided words equal ``T``                                    step 6
``c_cap_reached``            module 0 holds ``R[0] + C[0]`` words                             step 4
``c_all_in_flight``          module 0 has words granted, buffered and popped at once          step 8
``c_isolation``              module 0 fits its reservation while module 1 is truncated        step 4
``c_valid_truncated``        a truncated packet under a valid configuration                   step 4
``c_watch_behind_status``    the watched word, not a first word, leaves in a status row       step 19
``c_watch_last_row``         the watched word leaves in the ``K``-th row after it is visible  step 9
===========================  ===============================================================  ==========

Mutation check
--------------

The mutation check plants one fault at a time in a copy of the RTL and runs one named test against it, to show that the tests see a wrong line. The faults are deliberate test bugs. They live only in the mutation table and in copies under ``build/mutants/``, and none of them is ever applied to ``rtl/`` or switched on in the design.

Drawing the lines
~~~~~~~~~~~~~~~~~

``dv/mutants/draw.py`` takes its candidates from the RTL files of the default build's file list, each file up to its ``// ASSERTIONS`` line. A candidate is an ``if`` or ``for`` header or a one-line assignment, that is a line that matches this extended regular expression::

    ^\s*((end else )?if \(|for \(|(assign )?[a-z_][a-z0-9_.]*(\[[^]]*\])* <?= .*;$)

Lines that name ``rst_n`` or ``genvar``, labelled generate blocks (``begin :``), system tasks and assertions are left out, and so is a line where no operator below fits. The operators rely on the Verible layout, which puts a space on each side of a binary operator. The rule does not ask whether the default build reaches a line, so a line in a generate branch that the build leaves out can be drawn, and its survivor is then proved equivalent.

A line is control when it is an ``if`` or ``for`` header, or when the right side of its assignment holds a comparison, a logical operator, a step by one or a lone ``1'b0`` or ``1'b1``. It is also control when a part of the assigned name, between underscores or dots, is one of the words of ``CONTROL_NAME`` in the script (``state``, ``valid``, ``enable``, ``count``, ``ptr``, ``lock``, ``reset``, ``flush``, ``ready``, ``grant``, ``ack`` and a few more). Every other line is data.

The sorted candidates (``file:line``) are shuffled by ``shuf --random-source=<(yes <seed>)``, so the same RTL, table and seed give the same draw on the same coreutils. We walk the shuffled list and take lines until the requested numbers of control and data lines are found. A file gives at most two rows, counting the rows already in the table, which spreads the draw over the units, and a line whose text is already in the table or that a ``# left:`` line names is skipped.

The operators that fit a line are taken in the fixed order of the table below, and row ``M<n>`` gets the one at position n modulo their count. The fault goes in at the first place on the line where that operator fits. All operators but ``index-inc`` and ``if-invert`` act on the right side of an assignment only.

===============  ===================================================================
Operator         Fault
===============  ===================================================================
``eq-ne``        ``==`` becomes ``!=``, and ``ne-eq`` the reverse
``lt-le``        ``<`` becomes ``<=``, and ``le-lt``, ``gt-ge``, ``ge-gt`` likewise
``add-sub``      binary ``+`` becomes ``-``, and ``sub-add`` the reverse
``and-or``       binary ``&`` becomes ``|``, ``or-and`` the reverse, ``xor-or`` ``^`` to ``|``
``land-lor``     ``&&`` becomes ``||``, and ``lor-land`` the reverse
``not-drop``     a ``~`` is removed, and ``lnot-drop`` a ``!``
``const-flip``   a constant 0 becomes 1 or the reverse (``0``, ``1'b0``, ``'0``), not in an index
``reset-flip``   the same where a nonblocking assignment gives a lone constant, as a reset does
``index-inc``    an index that is a lower-case name, ``[i]``, becomes ``[i + 1]``
``if-invert``    ``if (c) begin`` becomes ``if (!(c)) begin``
===============  ===================================================================

A draw such as ``python3 dv/mutants/draw.py --seed <seed> --control 15 --data 15`` appends a ``# draw`` line and its rows to the end of the table and changes no line above them, and ``--list`` prints the candidates with their class. The script fills the test column with the first run of the unit testbench whose file list names the file (the shortest such list), or ``top/tb_top_2_profiles`` for a file that no unit testbench compiles. We then set each row to the shortest run most likely to catch its fault before the table is committed.

The table header gives the seed of every row in the table: ``gandaki`` drew M01 to M30 with the optional-mode units in the RTL, ``gandaki-2`` drew M31 and M32, and ``gandaki-3`` drew M33. The rule above does not give these rows again from those seeds, and a new draw takes a new seed.

Mutation table
~~~~~~~~~~~~~~

The table ``dv/mutants/table.tsv`` holds one tab-separated row per fault. It is committed before any of its rows has run. A row leaves it only if its fault does not build or its line is gone, and it then stays as a ``# left:`` line with that reason. A later draw takes a new seed and only adds rows, with numbers that continue the old ones.

==========  ==========================================================================
Column      Content
==========  ==========================================================================
id          ``M01`` upwards, never reused
unit        unit testbench that owns the file, or ``top``
file, line  RTL file and line number
class       ``control`` or ``data``
operator    operator kind from the table above
test        run name as ``dv/run_tests.py`` prints it, for example ``gdk_timing/tb_gdk_timing_1_commands``
result      outcome of the last recorded run, ``-`` before the first
waiver      reason why a surviving row is accepted, empty otherwise
old, new    the whole line before and after the fault, without its indentation
==========  ==========================================================================

Running
~~~~~~~

``make mutants`` runs the rows of the units listed in ``dv/mutants/ci.txt``, and ``make mutants-all`` runs every row. ``dv/mutants/run.py`` first runs every named test once on the unmutated RTL, in one call of ``dv/run_tests.py``, and stops with a failure if any of them fails, because a kill would then mean nothing. For each row it then copies ``rtl/`` and ``dv/`` to ``build/mutants/<id>/``, replaces the line there, and runs the named test on the copy through ``dv/run_tests.py --root``. The row's result comes from the runner's status line and the run's log, read with the simulator's error and build-error patterns of ``make test``. A row whose old text is not found on its line fails the check, and so does a table line that is neither a comment nor a row. The rows run in parallel with ``JOBS`` jobs and a wall-clock limit of ``MUTANT_TIMEOUT`` seconds each. ``MUTANT_FLAGS=--record`` writes the results into the table's result column.

==========  =========================================================================  ===========
Result      Meaning                                                                    Check
==========  =========================================================================  ===========
killed      the test failed on an assertion, a check, its end condition or its cycle   passes
            watchdog
survived    the test passed                                                            fails
waived      the test passed and the row carries a reason                               passes
no-build    the copy did not compile or elaborate, the row must leave the table        fails
time-out    the wall-clock limit ended the run                                         fails
error       the row could not be applied, or the run failed without an error line      fails
            (a crash)
==========  =========================================================================  ===========

The runner prints one line per row and then ``N killed, N survived, N waived``, and each copy keeps its logs under ``build/mutants/<id>/tests/``. A survivor gets a new test, or is proved equivalent to the unmutated RTL with eqy, and its waiver then starts with ``equivalent``. At most two rows may carry any other waiver, and the runner fails if more do.

``make mutants-eqy`` proves every row marked equivalent. For a row without a harness of its own eqy compares the module of the row's file with the fault against the same module without it, both read with yosys-slang and with the assertions left out. Only that file differs, so the modules below it are the same on both sides and are kept as black boxes. Only ports and flops are matched by name, because an internal net may differ where no flop or output can see it. ``make formal`` runs it, with the rows side by side in ``build/mutants-eqy``, because ``make mutants`` clears ``build/mutants/<id>`` of each row while it runs.

A unit joins ``dv/mutants/ci.txt`` in the landing where its own tests first pass, and its rows then run in CI.

Results
~~~~~~~

Every unit and top-level test passed in the landing of each draw, so every unit is in ``dv/mutants/ci.txt`` and ``make mutants`` runs all 45 rows. It took 30 seconds with two jobs on a loaded machine.

The buffer write rework removed the lines of M24 and M26, so they left the table, and a second draw with the seed ``gandaki-2`` added the data rows M31 and M32. M25 and M27 follow their lines, which moved. The buffer ECC moved the lines of several rows, which follow them, and a fourth draw with the seed ``gandaki-4`` took three control and three data rows (M34 to M39) from the lines changed since the release (``draw.py --since``). The files with changed lines already held two rows each, so that draw allows three rows a file, the smallest limit that fills it, and its line in the table says so.

The autoencoder mode added about 1,345 lines of RTL, so an eighth draw with the seed ``gandaki-8`` took four control and three data rows (M44 to M50) from the lines changed since the commit before its engine, at most two rows a file, which spreads them over the three engine files and the top level. M47 flips a constant of the convolution's slot table, whose shape check then stops elaboration, so it left the table, and a ninth draw with the seed ``gandaki-9`` added the control row M51 in its place.

Two of the new rows cannot be killed by a legal test, and eqy could not prove them, so each has a proof harness of its own in ``dv/mutants/proofs/``. ``make mutants-eqy`` runs a row's harness where one exists and eqy otherwise. A harness reads the row's module as it is and from the faulty copy under two names, gives both the same free inputs and asserts that every output is equal, and SymbiYosys must prove it by k-induction. A bounded result does not count. Flops without a reset start at zero in both copies, and the reset may return in any cycle.

- M44 sets the autoencoder fields of the minimal build to ones. In that build they are driven only by that line and read only by the packer, which ignores them without the mode, so the harness proves the packer of the minimal configuration with the fields at zero against the same packer with the fields at one (depth 2). The same harness in the default configuration does not prove.
- M48 inverts the enable of the latch of the second shift, the latent limit and the placement in the dense stage. The engine holds the select bit, the width and both shifts from the start cycle to the next, so the stage sees them stable in both cycles that could load them. The harness assumes exactly the input rules that the engine gives the stage (start low in reset, never in two cycles in a row, settings held over the start cycle), and it takes the dense sums of both copies from one free input, because their 256 multipliers kept the solver busy for more than ten minutes and the fault does not touch them (depth 6). Without the settings rule the proof fails at step 5.

=========  =====  ==========================================================================
Result     Rows   Rows and notes
=========  =====  ==========================================================================
killed     37     M09 was first given ``top/tb_top_26_dr8``, where the register file already
                  holds the reference latency until a link reset, so it survived. It now
                  names ``gdk_aligner/tb_gdk_aligner_6_linkreset``, which kills it.
                  M34, M35, M36 and M39 survived the unit benches that the draw gave
                  them, which never arm the injection or count an uncorrectable word.
                  They now name ``gdk_bufpath/tb_gdk_bufpath_1_ecc``,
                  ``gdk_bufpath/tb_gdk_bufpath_1_ecc_resets`` and
                  ``gdk_regfile/tb_gdk_regfile_11_ecc``, which kill them.
waived     8      M04, M18, M21, M25, M44 and M48 are proved equivalent by ``make mutants-eqy``.
                  M14 and M23 flip a reset value that no later cycle reads, each with its
                  reason in the table.
survived   0
no-build   0
=========  =====  ==========================================================================

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` runs every line of every ``tests.txt`` under ``dv/`` a second time in Verilator 5.052, with the same file lists, seeds and plusargs and with assertions on. ``dv/run_tests.py --simulator COV`` reads the Verilator commands from the ``COV_*`` variables of the Makefile, so the lists, the pass line and the known failures are handled as in ``make test``. Each file list is built once under ``build/coverage/<dir>/cache/``, as one job of the pool, and every run of that list reuses the image and writes its own data file next to its log. The runs marked ``random-init`` start from random state (``--x-initial unique`` in the build, ``+verilator+rand+reset+2`` in the run). Verilator takes ``+verilator+seed+<seed>`` as the seed of ``$urandom``, so a run draws other numbers than in the simulator, but always the same ones.

Only the RTL is instrumented (``--coverage-line``). Verilator counts every statement block as a line point and both sides of every ``if``, ``else`` and ``?:`` as branch points. ``verilator_coverage`` merges the data of all runs into ``build/coverage/merged.dat`` and writes it as lcov data, and ``dv/coverage/report.py`` counts the line (``DA``) and branch (``BRDA``) records of the files under ``rtl/``, per file and in total. A point counts once per source line, whichever instance or build reached it. The table goes to ``build/coverage/report.txt`` and to the screen.

The target fails on any of these:

- line or branch coverage of ``rtl/`` below 90 %,
- a missing ``verilator`` or ``verilator_coverage``, a failed build, a failed or crashed run, or a run without its data file,
- a record of the lcov data, a ``COVER`` line or an exclusion that the script cannot parse,
- a cover point of ``dv/coverage/cover_points.txt`` that no run hits.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage/exclusions.txt``: an RTL file, a line range, a word of the first line of that range and the reason. The report script drops the line and branch records in the range before it counts and lists every exclusion with the points it took. It fails when the first line no longer holds the word or the range takes no point, so an exclusion whose lines have moved is found. The ranges follow their text when the RTL moves, as the rows of the mutation table do. An exclusion never covers logic that a shipped build contains and no test reaches, which gets a test instead. Generate branches that a build does not elaborate carry no points in it, so they need no exclusion. Verilator places no point in the package, so the functions of ``rtl/gdk_pkg.sv`` (the SECDED encoder, the votes and the injection mask among them) are measured only through the lines that call them, the cover points and, for the code, the decoder proof. The testbench is not instrumented at all (``dv/coverage/verilator.vlt``).

The exclusions are of four kinds:

- functions that only fill a localparam table, which Verilator evaluates while it builds,
- code that only an assertion reads, and a property declaration that Verilator counts as a line,
- two branches of the I2C target that no bus sequence can reach, each with its reason,
- the function ``decision()`` of the allocator, because Verilator 5.052 counts no hit in an ``if`` branch that returns from a function (a four-line case shows the same), although every full and truncated grant of the tests comes from it.

Runs that pass in the simulator and fail only in Verilator are listed in ``dv/coverage/known_failures.txt``, one name and reason a line in the form of ``dv/known_failures.txt``, so the report still covers the rest. The list is empty.

Cover point totals
~~~~~~~~~~~~~~~~~~

``dv/coverage/cover_points.txt`` lists every point of `Cover points`_ by name, with the patterns written out (133 names). The report adds up the ``COVER`` lines of all coverage runs point by point and prints the totals. A point that no run hits fails the target, unless it is named in a line of the known issues in the README, which then gives its reason. A name that a run prints and the list lacks is printed as well, and does not fail the target.

Results
~~~~~~~

Every Verilator run passed, and no run is listed as a known failure. The figures are from the ``.ci/run`` with the tests of the autoencoder mode under traffic.

=========================================  =============================  ================  ==================
Figure                                     Measured                       Target            Make target
=========================================  =============================  ================  ==================
Runs in Verilator                          296 passed, 0 failed           every run passes  ``make coverage``
Line coverage of ``rtl/``                  2032 of 2032 (100.0 %) after   at least 90 %     ``make coverage``
                                           the exclusions
Branch coverage of ``rtl/``                2397 of 2397 (100.0 %) after   at least 90 %     ``make coverage``
                                           the exclusions
Cover points hit                           186 of 186, the rarest once:   every point       ``make coverage``
                                           the resets, upsets and
                                           isolation of the autoencoder
                                           tests, ``command_2`` and two
                                           injection cases
=========================================  =============================  ================  ==================

Each of the 18 models is translated by one Verilator job and its C++ files are then compiled side by side with the free slots of the pool. A chip-level model takes about 1.5 CPU minutes to translate and about 10 to compile at ``-O1``. The unit models of the register file, best choice and super trigger cell compile their testbench and unit into one large function, which took 5 to 9 minutes at ``-O1`` whatever the jobs. An optimize line in their ``tests.txt`` compiles them at ``-O0``, which takes 33 to 147 seconds each with the same coverage data and runs that stay short. A top-level run takes 20 to 60 CPU seconds in Verilator, and a register test 2 to 4 minutes against about 26 seconds in the simulator. `CI run time`_ gives the time of the whole target.

CI run time
-----------

``.ci/run`` starts the six checks of CI in one ``make -k -j N --output-sync=target``, with ``N`` the number of cores, or fewer where the memory gives less than 2.5 GiB a job (the largest single process of a run held 2.4 GiB), and they share its ``N`` job slots. ``dv/run_tests.py`` and ``dv/mutants/run.py`` take a token from the job server of make for every simulation, build or proof they start beyond their first, SymbiYosys takes its processes from the same job server, and the C++ compile of each Verilator model and each eqy proof borrow their jobs from the runner's slots through a fifo of the runner's own, which counts every token it lends and takes them all back when the compile or proof ends, also after a time-out. Run by hand without ``-j``, a runner serves ``JOBS`` slots itself. The waiting runs of all file lists take turns, so the register tests, whose model is built late, do not wait behind every top-level run. The runner builds and starts the file lists with the most source first, so the chip-level models lead, and a slot lent to a compiling make goes back to the pool when the make leaves it unused for half a second, so no core idles next to a long single-file compile. Each check prints its wall time when it ends, counted from the start of make, and ``.ci/run`` then prints the total wall time, the peak of ``MemTotal`` less ``MemAvailable`` sampled every 2 seconds, and the CPU seconds of the whole run from ``/usr/bin/time -v``.

Before the change, the checks ran one after another, each with 8 jobs of its own. We timed them that way on a clean clone of the release with an empty ``HOME``, on a machine that other work loaded to 20 to 60 processes, so the wall times are long and the CPU seconds are the figures to compare.

=========  =========  ===========  ===============================================================================
Check      Wall       CPU          Where the time went
=========  =========  ===========  ===============================================================================
lint       34 s       35 s         Verilator and slang, both builds
test       9 min 16   3,167 s      top-level runs 87 % of the run time, register tests 10 %, unit tests 3 %, image
                                   builds about 5 s in all
elab       1 s        1 s
mutants    42 s       93 s         18 tests on the unmutated RTL, then 30 rows
coverage   47 min 1   12,197 s     17 Verilator builds with one compiler each, 6,969 s added up (the register and
                                   top-level models 3,196 s, best choice 1,036 s, super trigger cell 733 s), the
                                   top-level runs 9,787 s, the register tests 4,236 s and the unit runs 177 s
formal     stopped    933 s        the bounded tasks 2 to 5 minutes each side by side, ``safety`` to its limit of
                                   600 s, then the equivalence proofs one row at a time (M04 30 s, M18 224 s, M25
                                   6 s, M21 stopped)
=========  =========  ===========  ===============================================================================

The run was stopped in the proof of M21, which alone took 32 minutes with 2 jobs in another run on the loaded machine. It splits into 1,834 eqy partitions of one yosys process each, two of which take about 28 CPU seconds and 600 MB.

Five things changed. The checks share one pool, so a core that one check leaves free goes to another. The runs of all file lists take turns. ``safety``, which runs to its limit of 600 seconds without closing, left ``make formal`` for ``make formal-pdr``. Verilator joins the C++ of a one-job translation into one file, on which a single compiler spent most of the 10 to 17 minutes of each chip-level build in the run above, so the translation now keeps the files apart (``--output-groups 0``) and the compile takes the free slots of the pool. The equivalence proofs of the mutation rows run side by side. Every test, coverage run, mutation row and proof task of CI other than ``safety`` is still run. The runs of ``make test`` build their images in about a second each, and the 18 tests that ``make mutants`` runs on the unmutated RTL repeat runs of ``make test`` for about 18 seconds, so neither was changed. The compile of the chip-level Verilator models stays at ``-O1``. At ``-O0`` a top-level run took about 8 times as long, and at ``-O2`` it was no faster while the compile took 1.65 times the CPU.

=======================================  ==========  ===========  ===========  ======================================
Run of ``.ci/run``                       Wall        CPU          Peak memory  Conditions
=======================================  ==========  ===========  ===========  ======================================
checks one after another (release)       over 72     16,426 s     not taken    loaded machine, formal stopped
                                         minutes     before the
                                                     stop
one pool, lists in build order           33 min 14   13,929 s     6,382 MiB    four low-priority proofs on the
                                                                               machine for its first 20 minutes
one pool, runs of the lists take turns   32 min 54   15,562 s     4,972 MiB    nothing else on the machine
the same with the buffer ECC             39 min 23   18,581 s     4,774 MiB    nothing else on the machine
the same with the autoencoder engine     43 min 8    20,293 s     4,897 MiB    nothing else on the machine
the same with the buffer-path fix        57 min 36   27,427 s     5,424 MiB    nothing else on the machine
the autoencoder mode, largest lists      26 min 40   12,646 s     4,727 MiB    nothing else on the machine
first, lent slots returned
the same with the mode's tests under     29 min 25   13,849 s     4,579 MiB    nothing else on the machine
traffic
the same, documents changed only         30 min 50   14,538 s     4,040 MiB    nothing else on the machine
the limits of the lane count taken and    26 min 28   12,471 s     4,390 MiB    nothing else on the machine
the reset release timed
=======================================  ==========  ===========  ===========  ======================================

In the run with the lists in build order, formal ended after 8 min 53 s, test after 24 min 4 and coverage after 33 min 14, and the register tests in Verilator ran last, alone on the machine for the final 6 minutes. The peak memory counts every process on the machine, and the largest single process held 2.4 GiB. In the run with turns, formal ended after 16 min 26 s, test after 21 min 59 and coverage after 32 min 54, and the last register test ended 6 minutes before the last top-level run. The CPU seconds of the checks, 29 and 32 minutes of 8 cores in the two runs, put the floor of ``.ci/run`` at about the half hour, because every run of the simulator also keeps helper threads busy, and half of them went into the top-level and register runs in Verilator (4,682 and 2,315 s of run time), where a register test takes 2 to 4 minutes against 26 seconds in the simulator. In the run with the buffer ECC, formal ended after 8 min 4 s, test after 25 min 14 and coverage after 39 min 23. It ran 250 runs in each simulator, 36 mutation rows and six proof tasks, where the run before the ECC had 214, 30 and five. In the run with the fix of the buffer path, mutants ended after 3 min 16 s, formal after 20 min 33 s, test after 39 min 18 and coverage after 57 min 36, with 278 runs in each simulator, 38 mutation rows and seven proof tasks. An earlier run of the same tree failed coverage on an exclusion whose lines had moved, after 55 min 35, and its coverage data passed once the exclusion followed its lines. In the run with the autoencoder mode, mutants ended after 1 min 26 s, formal after 6 min 37 s, test after 17 min 28 and coverage after 26 min 40, with 289 runs in each simulator. The runner started the chip-level and register models first, their builds took 4 to 7 minutes, and the three unit models compiled at ``-O0`` took under 2 minutes each. The CPU seconds fell to less than half of the run before although the runs grew, and we have not measured how much of that comes from the slots returned to the pool. The margin to the half hour is 3 min 20 s on 8 cores, so a machine with fewer cores will not meet it. With the mode's tests under traffic, seven more runs in each simulator, mutants ended after 1 min 29 s, formal after 4 min 24 s, test after 18 min 3 and coverage after 29 min 25, 35 seconds inside the half hour. A second run of the same RTL and tests took 30 min 50 s, so the half hour is met only in some runs. With the limits of the lane count taken in the configuration error, mutants ended after 1 min 24 s, formal after 4 min 28 s, test after 14 min 59 and coverage after 26 min 28.

Known gaps
----------

- ``make coverage`` takes about two thirds of the CPU time of CI, and half of CI goes into the top-level and register runs in Verilator. The register tests run about six times as long there as in the simulator, and we have not found why.
- The coverage runs draw their random numbers in Verilator, so from the same seeds they take other stimulus than the runs of ``make test``, and no coverage is counted on the simulator's runs.
- Every formal property is proved only to a bound of 11 to 22 cycles from reset in CI, and to 14 to 22 cycles by ``make formal-deep``, short of its 30. Neither the k-induction of properties 1 to 4 nor PDR on any property has closed within its time limit (see `Formal proofs`_).
- The register file, the aligner and the buffer are laid out at reduced sizes (see Gandaki-CONC layout), so their routed netlists are proved and tested at those sizes only. The routed chip is proved only unit by unit, and no make target proves the synthesized chip as a whole.
- The top-level netlist tests are seven runs of six tests, ``profiles`` on both builds, ``mode_each``, ``reset_chip``, ``ecc_counters`` and ``mode_buffer_reset`` on the default build and ``mode_minimal`` on the minimal build. They run without timing (``-nospecify``) and without forced upsets, and the only resets under traffic among them are the chip reset and the buffer resets of ``gate-compare``. The testbench reads the output words as two-state values, so outside ``gate-compare`` an x on ``out_word`` is caught only where it changes a compared value.
- The packer, the allocator, the best-choice unit, the I2C target and the output formatter are proved with the x of their RTL as a don't-care. In the packer and the allocator it comes from a read of a three-entry array with the index 3, which neither the module index nor the grant outcome can hold. In the best-choice unit and the I2C target it appears only in the reference that synthesis writes and reaches no register, and in the formatter only in the assertion code.
- The copy count does not check the voter, which only the gate-level upset test covers.
