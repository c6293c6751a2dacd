Design review
=============

Before any design work the plan was reviewed by working concrete cases through it, with only the requirements and the plan at hand. A second review of the plan, and the design work itself, found further cases. Each row gives the failing case, its severity, the fix or the reason for none, and the tests or make targets that exercise it.

Unit tests are named ``<unit>/<test>`` and top-level tests ``top/<test>`` and ``regs/<test>``, all run by ``make test``. The long runs of ``dv/top/targets.txt`` are run by ``make targets``, and the proof tasks of ``dv/formal/gdk_bufpath.sby`` by ``make formal`` and ``make formal-pdr``.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Tests and runs
   * - DR-1
     - Reservations of 128/128/128 leave an empty pool. A module that fills its reservation exactly with a 21-word packet cannot place its next truncated packet, which is dropped. The same happens whenever the pool is below three headrooms or a cap is below one.
     - serious
     - Validity rule ``C[m] >= H`` and ``sum(R) + E * H <= T``, with the configuration error raised otherwise.
     - ``top/dr1_invalid``, ``top/dr1_valid`` (10,000 crossings in ``make targets``), ``regs/config_error``, ``gdk_regfile/config``, ``gdk_bufpath/invalid``. Task ``nodrop`` of ``make formal`` proves the no-drop property under a valid configuration to 14 cycles from reset. The unbounded attempt (task ``nodrop_pdr`` of ``make formal-pdr``) did not close within 600 seconds.
   * - DR-2
     - At one to three output lanes with three modules, the output drains less than one word per module per crossing, the buffer fills with one-word packets and packets are lost.
     - serious
     - Total limit ``T = min(depth, 33L - 5)``, and the validity rule rejects lane counts that cannot carry the enabled modules.
     - ``top/dr2`` at 4 lanes with three modules, 2 lanes with one module (10,000 crossings each in ``make targets``), and 3 lanes with three modules and 1 lane with one module flagged invalid, ``top/lanes`` at 4 to 12 lanes, ``gdk_bufpath/lanes``.
   * - DR-3
     - With a reference latency per module, one slot carries different crossings of different modules, so packets leave out of crossing order.
     - serious
     - One chip-wide reference latency, and per-lane delays of 0 to 7 absorb the skew.
     - ``top/latency_spread`` (pin latencies 0 to 7 over all 36 lanes, crossing order checked by the scoreboard).
   * - DR-4
     - A buffer reset in the middle of a 21-word packet on the wire cuts it, and the receiver frames idle words and the next packet as its tail.
     - serious
     - A start-of-packet bit with every word. The formatter finishes the started packet and discards the packets behind it.
     - ``top/dr4``, ``top/reset_buffer`` (access in the first crossing after the reset), ``gdk_bufpath/resets``.
   * - DR-5
     - Reservations rewritten with 280 words buffered let a newly enabled module push the buffer past its depth and make two modules drop truncated packets.
     - serious
     - Enables, reservations, caps and lane count are staged and take effect together at the switch after a buffer reset, and every acceptance also checks the total against ``T``.
     - ``top/dr5``, ``gdk_bufpath/writes``, ``regs/write_read``, assertions on the depth and on ``R + C`` in the allocator.
   * - DR-6
     - The best-choice sort needs about five stages and compaction three, so the first cycle budget did not add up, and the full-buffer wait was overstated by one crossing.
     - serious
     - Budget with a five-stage mode stage, at most 15 cycles, and a full-buffer wait of 32 crossings.
     - ``top/target_latency`` and ``top/target_latency_modes`` in ``make targets`` (15 cycles with an empty buffer and 53 with a full one, in threshold, best-choice, super-trigger-cell and repeater mode), ``make synth``.
   * - DR-7
     - A status word sent in the middle of a packet is taken as a data word, and every later packet is misframed.
     - serious
     - Status rows at fixed positions with a sync pattern. The receiver skips their first slot.
     - The top-level collector frames by position and count alone in every top-level test, ``top/dr4``, ``top/lanes`` at 12 lanes with 21-word packets.
   * - DR-8
     - Changing the reference latency in mid-run emits one crossing twice with matching headers.
     - minor
     - The reference latency takes effect at a link reset only.
     - ``top/dr8``, ``gdk_aligner/linkreset``.
   * - DR-9
     - A repeater packet has no length that the receiver can derive, so a mode change loses framing.
     - minor
     - Every packet whose truncation flag is clear is ``ceil((22 + 13 * count) / 32)`` words in every mode.
     - ``top/mode_change`` (mode, ``N`` and ``k`` rewritten seven times under saturated traffic on every module, framed by the count alone).
   * - DR-10
     - An off-phase fast-command strobe makes a one-cycle crossing and drops module 2's packet.
     - minor
     - The phase is fixed by the first strobe after reset. Later off-phase and missing strobes are counted and ignored.
     - ``top/dr10``, ``gdk_timing/phase``, ``regs/counters_and_snapshot``.
   * - DR-11
     - The select stage holds a 25-operand sum, the sum code and a popcount in one cycle.
     - minor
     - The sum is carried in carry-save form and resolved in the select cycle, the sum code is formed in the packer's compaction cycles, and the first half's popcount starts a cycle early.
     - ``make synth``, where the layout estimate of the default build meets 80 MHz at the slow corner. The netlist before fan-out repair misses the clock, worst in the allocator's occupancy update and the timing unit's counters. The selector and the packer, each laid out alone by ``make pnr``, meet the clock at both corners.

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Tests and runs
   * - DR-12
     - A counter reset zeroes the crossings still in flight to the aligner. The expected header jumps to the new count while the delayed words still carry the old one, so every lane mismatches, every cell is forced to zero and the packets carry wrong crossing ids.
     - serious
     - The aligner keeps its own aligned-crossing count, which clears exactly ``D`` crossings after the counter reset. Packet ids and header checks use it, and senders reset in the same crossing as the chip.
     - ``gdk_aligner/creset``, ``top/reset_counter`` (counter reset with the buffer full).
   * - DR-13
     - The three copies of a triplicated register have the same clock, reset and next value, so synthesis may merge them and reduce the voter to a wire. No RTL test or equivalence check would notice.
     - serious
     - Every copy is its own preserved wrapper (``gdk_tmr_copy``) with keep attributes, and the synthesized netlist is checked for three flops per bit and simulated with forced upsets.
     - ``make tmr-check`` (5217 bits, three distinct flops each), ``make tmr-gate``, ``regs/forced_upset``, ``top/upsets``, and on the routed register file at its one-module size ``make tmr-check-routed`` and ``make tmr-gate-routed``.
   * - DR-14
     - A lane that repeats one word stays locked at the old delay, its headers mismatch by one crossing from then on, and its cells stay zero until a link reset.
     - serious
     - A crossing-id mismatch after the delay line counts as a bad header for loss of lock, so the lane searches again and relocks with its new latency by itself.
     - ``gdk_aligner/slip``, ``top/slip_word``, ``top/relock_burst``.
   * - DR-15
     - A buffer reset restarts the status-row count and changes the lane count in the middle of a packet, so the receiver misframes.
     - serious
     - Status rows are counted from the chip reset only. The staged settings, the new lane count among them, take effect at the first status row after the started packet has ended, and that row's status word carries the new lane count and the ``applied`` flag.
     - ``top/buffer_switch``, ``top/dr4``, ``gdk_bufpath/resets``.
   * - DR-16
     - A super-trigger-cell sum of four cells needs 20 bits, and the 4-bit exponent of the cell code cannot hold it, so a large deposit reads as zero.
     - minor
     - The sum is coded with a 5-bit exponent and a 3-bit mantissa with floor rounding, followed by the 2-bit index, in the 13-bit field whose position identifies the group.
     - ``gdk_stc/edges`` (four cells of exponent 14 and 15 at full-scale gain) and ``top/mode_super_cell`` (full-scale gains and top codes give group sums of 20 bits).

Found during design
-------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Tests and runs
   * - DR-17
     - The decisions of a crossing see the words drained by the output only five crossings late, because each decision is made before its packet is written. A module without reservation that truncates behind a full buffer keeps adding one word per crossing for that long beyond the drain bound ``K``, so with a cap of exactly ``H = K - 1`` its truncated packets could be dropped under a valid configuration.
     - serious
     - Headroom ``H = K + 4``, the smallest value that the argument in Gandaki-CONC interface, Validity and drops, supports. Up to ``K + 3`` words of a truncating module can still count, since module 2 becomes visible a row late, and the next truncated packet takes one more. The validity rule follows from it. The proof build has 8 output lanes and 8 banks, so both modules fit in 16 words from 5 lanes on. The allocator asserts that a valid setting never drops a packet.
     - ``gdk_bufpath/behind`` at 4 to 12 lanes in the default build and at 5 to 8 lanes in the proof build. A module at reservation 0 and cap ``H`` runs behind saturated modules for 4,000 crossings without a drop, a saturated packet is truncated in every crossing after the first 66, and one more reserved word or a cap of ``H - 1`` raises the configuration error. At the top level ``top/headroom_behind`` runs the same at every lane count from 4 to 12 with the allocator model checking every decision. Also ``gdk_bufpath/headroom``, ``gdk_bufpath/edge`` and ``gdk_regfile/config``. Task ``nodrop`` of ``make formal`` proves the no-drop property bounded, to 14 cycles from reset.
   * - DR-18
     - Two counter resets less than ``D + 2`` crossings apart. The aligned crossing counter restarted for the second reset only, so the crossings sent between the two carried ids counted from the first reset, every locked lane mismatched their headers, good cells were zeroed and lanes could lose lock.
     - serious
     - The aligner keeps the age of every counter reset of the last 16 crossings and follows each reset on its own, so every crossing carries the id of its sender crossing.
     - ``gdk_aligner/cpair``, ``top/counter_pair`` (spacings 1 to ``D + 1``, with the aligner model), ``top/count_link``.
   * - DR-19
     - A lane that searches during a counter reset, after a link reset or a loss of lock, locks on words sent before the reset and measures its latency across the step. With the delay this gives out of range the lane is treated as unlocked and never checked, so it stays dead until the next link reset. With the delay in range its headers can pass the crossing-id check for a few crossings, and the lane then gives the cells of another sender crossing, with the error flag only if another lane of the module is unused.
     - serious
     - A searching lane neither counts nor locks while a counter reset is less than 16 crossings old, so it locks only on words sent after the reset.
     - ``top/count_link`` (link resets in the first, a middle and the last crossing of the count-up after a counter reset, with the aligner model), ``gdk_aligner/cpair`` (a link reset two crossings after a counter reset, against the unit model).

Review of the autoencoder mode
------------------------------

The plan of the autoencoder mode was reviewed on its own before design work, with the requirements, the plan and the documents of the block as built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Tests and runs
   * - DR-20
     - Three modules in the mode at ``W = 6`` on 12 lanes need 96 words in eight rows, where the lanes carry 95 because of the status slot, so about 1.4 % of packets are truncated after some 2,000 crossings, and about 26 % at ``W`` of 7 or 8.
     - serious
     - The specification gives the count and words of every ``W`` and says that three modules fit twelve lanes with ``W`` up to 4.
     - ``top/ae_profiles`` (``W = 4``, no truncation, latency within 16 cycles), ``top/ae_truncation`` (``W`` of 6 and 8, truncations counted and every decision checked by the allocator model), ``target_latency_ae``.
   * - DR-21
     - Cycles ``a + 5`` and ``a + 7`` held a resolving add, an activation, a shift, a saturation and a multiply with its tree, and no cycle can be added within the latency bound.
     - serious
     - The convolution sum is resolved in ``a + 4`` and ``a + 7`` keeps only the latent step. One engine was synthesized at the slow corner before the rest of the mode, with all 32 dense inputs in ``a + 6`` as the fallback.
     - ``make synth-unit UNIT=gdk_ae`` (slack per engine cycle in the test plan), ``target_latency_ae``, ``make pnr-ae`` (the engine laid out whole at both corners), ``make synth`` (the three engines in the default build).
   * - DR-22
     - A weight commit at a crossing boundary lands between ``a + 3`` and ``a + 4``, so one crossing multiplies cell 16 by the old weight and cell 24 by the new one.
     - serious
     - A weight or bias commit waits in a write slot and becomes visible as a second cycle begins, with one apply rule per layer. ``W`` and both shifts travel in the crossing token.
     - ``gdk_regfile/ae`` (the cycle in which the slot takes a commit in either phase), ``gdk_ae/weights`` (weights changed at second cycles with crossings in flight), ``top/ae_switch`` (a convolution and a dense weight rewritten under traffic, checked by the model with the per-layer rule), ``top/ae_writes`` (every weight kind and setting committed once in each cycle of a crossing under traffic, the first crossing that takes each value checked).
   * - DR-23
     - ``Mode`` has two bits per module and all four values are used, so a fifth mode cannot be selected there.
     - minor
     - A new one-byte register, ``AeSelect``, has one bit per module.
     - ``regs/autoencoder`` in both builds, ``gdk_regfile/ae``, ``top/ae_minimal`` (the configuration error of the minimal build), ``top/ae_switch``.
   * - DR-24
     - ``W`` changed between the allocation request and the packing writes four words into a three-word allocation and corrupts the occupancy.
     - minor
     - ``W`` is captured in the crossing token.
     - ``top/ae_switch`` (``W`` changed under traffic, each crossing's count and length checked by the model), ``gdk_packer`` (count and request length of every ``W``).
   * - DR-25
     - The convolution needs about 360 multipliers per module, not 320, and an idle engine kept toggling between two products.
     - minor
     - The counts are corrected. The codes are gated to zero and the activations load zeros outside the mode.
     - ``make synth-unit UNIT=gdk_ae`` and ``make pnr-ae`` report the area. Power is not measured.

Review of the buffer ECC
------------------------

The plan of the buffer ECC was reviewed on its own before design work, with the requirements, the plan and the documents of the block as built. The last row was found during design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Tests and runs
   * - DR-26
     - A double error in a header's count at 12 saturated lanes misframes the receiver, and with no idle word on the lanes it never regains its framing.
     - serious
     - The status word gives the lane of the first packet start in its row, and the row index shrinks to 5 bits to make room. A receiver that misses that start re-frames there (Gandaki-CONC interface, Output rows). At one lane a status row holds no data word, so this gives no re-framing point there, which is listed as a known issue.
     - ``top/ecc_header`` (double errors in header counts under saturated 12-lane traffic, the collector re-frames at the next status row with a start and checks every later packet against the model), ``gdk_bufpath/ecc``.
   * - DR-27
     - An injection that flips two copies of one voted tag bit credits a word of module 0 to module 2, so the occupancy leaks or the total passes the depth and every packet is dropped.
     - serious
     - A two-bit injection chooses among the 39 code bits only. The allocator asserts that a drain never exceeds a module's occupancy. An upset of two copies of one bit is stated as outside what the code corrects.
     - ``top/ecc_single`` (one copy of each tag and start bit, at 12 and 1 lanes), ``top/ecc_flip`` (forced flips of buffer entries), ``gdk_bufpath/ecc``. The drain assertion runs in every buffer-path and top-level test.
   * - DR-28
     - The status word has no free bit for the uncorrectable-word flag.
     - minor
     - The row index shrinks to 5 bits, which leaves room for the flag and the start lane.
     - The collector checks the index, the start lane and the flag of every status row in every top-level test, and ``regs/ecc_status`` checks the flag.
   * - DR-29
     - An injection armed when the next write group is discarded, when module 0 is disabled, or in the cycle of its own clear had no defined outcome, and only header words could be hit.
     - minor
     - The injection acts on the first write group written after its commit that has a word at the chosen index, after the late select, and a software write wins over the clear.
     - ``top/ecc_armed_idle``, ``top/ecc_reset_armed`` (a hit group discarded by a buffer reset, an injection armed during the flush, and one armed before a group that the discard drops as it arrives), ``top/ecc_disabled``, ``top/ecc_same_cycle``, ``top/ecc_field`` (a field word and the last word of a 21-word packet), ``regs/ecc_inject``, ``gdk_regfile/ecc``.
   * - DR-30
     - A flush that finishes by the count of an uncorrected header reads count 36 for a 3-word packet and never ends. A word at 1 lane sits in the read window for many samples and could be counted many times.
     - minor
     - The finish follows the voted start bits, every reader votes, and each word is counted once at its pop.
     - ``top/ecc_reset_count`` at 1 and 12 lanes, ``top/ecc_counters`` at 1 lane, ``gdk_bufpath/ecc_resets``.
   * - DR-31
     - The finish by voted start bits cannot tell whether the finished packet ends at the last word of a read window that fills every lane, because the next word lies outside the response. Waiting a row moves the switch row by eight rows with no error, and falling back on the count lets a corrupted count cut the finish short.
     - minor
     - The buffer reads the start copies of the word after the window through a second read port of each bank and reports its voted start bit, or a start where no word follows.
     - ``gdk_bufpath/finish_window`` (nothing, a packet, or a packet written late behind the finished packet, with the entry after the window holding a word of the previous lap whose start bit is clear).

Found after the buffer ECC
--------------------------

A top-level test at one lane found the first fault, and synthesis of the full design the second. The change that fixes both was reviewed on its own by working buffer resets at every point of a flagged packet's life through the RTL and a scratch testbench, and no further fault was found.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Tests and runs
   * - DR-32
     - A module drops a truncated packet, its next packet takes the error flag at its grant, and a buffer reset discards that packet before it starts, in flight (the group of module 2 of the last decided crossing arrives in the first discard cycle), written but not yet visible, or buffered behind other words. The allocator cleared the pending flag at the grant, so the module's first packet after the switch left without the flag. Seen at one lane with ``ecc_reset_armed`` on seeds 9101 and 9102. The unit model of the buffer path made the same mistake.
     - minor
     - The formatter passes on the packets discarded per module. The allocator counts per module the packets granted from the flagged one on and sets the flag pending again when a discard of the module reaches that count. The unit model keeps the flag pending for every discarded packet that carried it.
     - ``top/ecc_reset_armed`` (seeds 9101 and 9102), ``top/flag_reset`` (13 runs at 1 and 12 lanes, threshold and best choice, the packet in flight, just written or behind other words), ``gdk_bufpath/flag_discard`` (the reset in every cycle from the grant to the read), ``gdk_bufpath/invalid``, property 8 in task ``flag`` (22 cycles) and its cover at step 22, and an allocator assertion on the timing of the discard reports in every buffer-path and top-level test.
   * - DR-33
     - The formatter voted the three copies of the start bits and tags of the registered read response inside the read-request loop (vote, take, pop count, then the buffer's packet counts and head pointers), and the buffer voted them again for its pop count. The netlist of the default build missed the clock on that loop by 2.29 ns before fan-out repair, where the release had -0.06 ns.
     - minor
     - The buffer votes every entry once, before its response register. The response carries the voted start bit and tag, a registered copies-differ bit and the data and check bits of each offset, and every user takes them. With the vote alone moved the loop still missed by 1.41 ns, so the buffer also reports the first voted start of the window with the response and forms the packets left after every possible pop ahead of the pop count. The loop then keeps +1.41 ns in the netlist of the default build.
     - ``make synth`` (the loop's slack in the netlist as written), ``make pnr-outfmt pnr-buffer``, every ``gdk_bufpath`` and ECC test, and the window check of the proof harness, which compares the voted response with the stored copies.
