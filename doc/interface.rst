Gandaki-CONC interface
======================

Gandaki-CONC takes the trigger cells of three calorimeter modules, 48 cells a module in every bunch crossing, and sends one packet per enabled module per crossing on one to twelve 32-bit output lanes. On the way the input lanes are aligned, each cell is calibrated and compared with its threshold, and the packets wait in a 384-word buffer that the three modules share under reservations and caps. The limits given below are the specification's.

Ports
-----

There is one clock. Inputs are sampled and outputs change on its rising edge. The cycle in which an output changes is the first cycle that shows its new value.

================  =====  =========  ==========================================================
Port              Dir    Width      Description
================  =====  =========  ==========================================================
``clk``           in     1          Core clock, 80 MHz, two cycles per bunch crossing
``rst_n``         in     1          Chip reset, asynchronous, active low
``i2c_addr``      in     7          I2C device address, static
``i2c_scl``       in     1          I2C clock, asynchronous
``i2c_sda``       in     1          I2C data, asynchronous
``i2c_sda_low``   out    1          Pulls SDA low while asserted (open drain)
``fc_word``       in     8          Fast-command word
``fc_strobe``     in     1          Fast-command strobe, once per crossing
``lane_word``     in     36 x 32    Input lane words, lane ``i`` belongs to module ``i / 12``
``lane_valid``    in     36         One valid per input lane
``out_word``      out    12 x 32    Output lane words, valid with ``out_strobe``
``out_strobe``    out    1          High in the one cycle per crossing that carries an output row
================  =====  =========  ==========================================================

Crossings and counters
----------------------

A crossing lasts two core cycles, and the fast-command strobe marks its first cycle. We number the crossings at the pins from the first strobe after the block leaves reset. That strobe is in crossing 0, and crossing ``k`` begins ``2k`` cycles after it. Nothing but the I2C target and the register file works before that strobe.

The first strobe fixes the phase, and only a chip reset releases it. Its word is decoded like any other. From then on a strobe is expected in the first cycle of every crossing. A strobe in a second cycle is ignored together with its word, and it is counted as a phase error. A crossing without a strobe is counted as a phase error too, and it acts as an idle command. A crossing whose only strobe is in its second cycle is counted as two phase errors.

Every crossing has a 5-bit local crossing id, a bunch number from 0 to 3563 and a 32-bit orbit number. They are zero in crossing 0 and advance once per crossing. Crossing 1 thus has crossing id 1 and bunch 1. The orbit number advances when the bunch number wraps to 0, and it wraps from ``0xFFFFFFFF`` to 0.

Fast commands
~~~~~~~~~~~~~

A fast-command word is ``{code, ~code}``, the 4-bit code followed by its complement. A word sent with the strobe of crossing ``y`` acts at the start of crossing ``y + 1``, and at most one command acts in a crossing. A word that is not of this form, or whose code is not in the table, is ignored and counted as a fast-command error.

====  ========  ==============  ===================================================================
Code  Word      Command         Effect in crossing ``y + 1``
====  ========  ==============  ===================================================================
0     ``0x0F``  Idle            None
1     ``0x1E``  Counter reset   Crossing id and bunch number are 0. The orbit number does not
                                advance, even where the bunch number was 3563.
2     ``0x2D``  Orbit reset     Orbit number is 0. Crossing id and bunch number advance as usual.
3     ``0x3C``  Link reset      Every input lane drops its lock and the reference latency is
                                applied, see `Link reset`_
4     ``0x4B``  Buffer reset    Buffered packets are discarded and the staged settings are
                                applied, see `Buffer reset`_
5     ``0x5A``  Snapshot        Lane words and counters are copied, see `Snapshot`_
====  ========  ==============  ===================================================================

I2C target
----------

The target answers on the 7-bit address set by ``i2c_addr`` and turns each transfer into one-byte register accesses. Register addresses are 16 bits, sent high byte first. The target runs at standard mode, fast mode, fast-mode plus and any faster rate within the limits of `Pin timing`_. It never stretches the clock. In the table ``S`` is a START, ``Sr`` a repeated START and ``P`` a STOP.

============  ==================================================================  ==============================
Transfer      On the bus                                                          Register accesses
============  ==================================================================  ==============================
Write         ``S``, address + W, address high, address low, ``n`` data bytes,    one write per data byte, at
              ``P``                                                               ``addr``, ``addr + 1``, ...
Read          ``S``, address + W, address high, address low, ``Sr``,              one read per data byte, at
              address + R, ``n`` bytes from the target with an ACK after each     ``addr``, ``addr + 1``, ...
              but the last and a NACK after the last, ``P``
Current read  ``S``, address + R, ``n`` bytes as above, ``P``                     one read per data byte, from
                                                                                  the address pointer
============  ==================================================================  ==============================

The address pointer is loaded when the low address byte has been acknowledged. It advances by one with each register access, wraps from ``0xFFFF`` to 0 and is kept between transfers. A current read therefore continues after the last byte written or read. A device address other than ``i2c_addr`` is not acknowledged, and the target then ignores the bus until the next START or STOP. A data byte written to the target's address is always acknowledged, whatever the register address.

The write of a data byte is issued in the cycle in which ``i2c_sda_low`` is released at the end of that byte's ACK. We call this cycle the commit cycle of the write. The read of the first byte of a read transfer is issued in the cycle in which ``i2c_sda_low`` is asserted to acknowledge the device address. Each further read is issued when the target sees SCL rise in the controller's ACK, 8 or 9 cycles after the pin. No read is issued after a NACK, and ``n`` bytes that end with a NACK cost ``n`` reads.

Pin timing
~~~~~~~~~~

SCL and SDA pass through a two-flop synchronizer and a filter that passes a new level after five equal samples. START and STOP are taken from SDA two cycles later than SCL to let SDA change in the same cycle as the SCL falling edge.

===============================================================  ===============================
Quantity (80 MHz core clock)                                     Value
===============================================================  ===============================
Pulse on SCL or SDA that is always suppressed                    shorter than 4 cycles (50 ns)
Level on SCL or SDA that is always seen                          5 cycles (62.5 ns) or longer
SCL low time, needed by the target                               11 cycles (137.5 ns)
Data set-up to SCL rising, needed by the target                  3 cycles (37.5 ns)
Data hold after SCL falling, needed by the target                0
START hold, needed by the target                                 5 cycles (62.5 ns)
START and STOP set-up, needed by the target                      0
SDA high before a START or repeated START, needed by the target  5 cycles (62.5 ns)
SDA low before a STOP, needed by the target                      5 cycles (62.5 ns)
SCL falling at the pin to ``i2c_sda_low`` changing               8 or 9 cycles (100 to 112.5 ns)
===============================================================  ===============================

The target asserts ``i2c_sda_low`` only while it sees SCL low, and it holds each data bit and ACK until it sees the next falling edge. The least SCL low time lets the target's own change of SDA pass the filter before SCL rises. With a shorter low time the target can take that change for a START or STOP. Every SDA level of a START or STOP must pass the filter as well. With a data hold of 0 the START hold is the whole low level of a START, and with a STOP set-up of 0 the low level before a STOP can be as short as the data set-up time, so both are given as five cycles.

Bus errors
~~~~~~~~~~

A START or STOP in the middle of a byte ends the transfer. A byte from the controller that is cut this way is never written, and the address pointer keeps its value. A byte that the target sends was read at the ACK before it, so a START or STOP inside it leaves the pointer past that byte. A START or STOP in the SCL high time of an ACK from the controller leaves the pointer past the next byte, which was read at that ACK but never sent. A chip reset drops the transfer too. After a START the target expects a device address, and after a STOP it waits for the next START.

Input lanes
-----------

Every lane carries one 32-bit word per crossing with its own valid, in either cycle of the crossing. A word belongs to the crossing in which it arrives. If a lane delivers two words in one crossing the later one is kept, and a crossing with no word is a missing word on that lane.

========  ========  ================================================
Bits      Field     Description
========  ========  ================================================
31:28     header    sender crossing id modulo 16
27:21     code 0    energy code of cell ``4 * j``
20:14     code 1    energy code of cell ``4 * j + 1``
13:7      code 2    energy code of cell ``4 * j + 2``
6:0       code 3    energy code of cell ``4 * j + 3``
========  ========  ================================================

Here ``j = i mod 12`` is the number of lane ``i`` within its module, and cells are numbered 0 to 47 within a module. A lane is a bit stream of such words, sent most significant bit first. Bit 0 of one word is followed by bit 31 of the next. The word boundary need not fall on the boundary of the lane words, and the block finds it itself.

Every sender is expected to reset its crossing id with the same counter reset as the block. The sender's word of crossing ``n`` then carries the local crossing id of crossing ``n``, modulo 16.

Header search
~~~~~~~~~~~~~

Every lane keeps its last three words, ``w0`` from the crossing that has just ended and ``w1`` and ``w2`` from the two before. For a bit offset ``o`` from 0 to 31 the candidate word is ``({w1, w0} >> o)[31:0]``, which holds the low ``o`` bits of ``w1`` followed by the high ``32 - o`` bits of ``w0``. At offset 0 the candidate is ``w0`` itself. The header at offset ``o``, bits 31:28 of the candidate, is good when

- ``w0`` and ``w1`` were received, and ``w2`` too unless ``o`` is 0,
- it equals one plus the header at the same offset one crossing earlier, modulo 16.

All 32 offsets are tested in every crossing.

Lock and loss of lock
~~~~~~~~~~~~~~~~~~~~~

A searching lane counts consecutive good headers at each offset. It locks when the count of an offset reaches ``LockGood``, to the lowest such offset if several reach it in the same crossing. With ``LockGood`` below 2 a lane can lock to a wrong offset whose header happens to step once, so we recommend 3 or more.

A locked lane looks only at its own offset and judges the words of crossing ``n`` at the start of crossing ``n + 1``. They add one bad event when their header is not good, and one more when the lane had a crossing-id mismatch in the crossing aligned in ``n + 1``. That check is made during crossing ``n``, so its outcome is known when the words of crossing ``n`` are judged. Words without an event return the count to 0. When the count reaches ``LockBad`` the lane loses lock on the words of crossing ``n``, and it searches again from the words of crossing ``n + 1`` with all offset counts at 0. A value of 0 in ``LockGood`` or ``LockBad`` acts as 1.

A searching lane neither counts nor locks on the words of crossing ``x`` when a counter reset acted in any of the crossings ``x - 15`` to ``x``, and its offset counts are 0 after those words. Words sent before the reset can arrive until crossing ``y + λ - 1``, and a lock on them would measure the latency across the step, so a lane that searches during a counter reset in crossing ``y`` locks on the words of crossing ``y + 15 + LockGood`` at the earliest.

Latency and delay
~~~~~~~~~~~~~~~~~

At lock the lane's latency is ``λ = (x - h) mod 16``, where ``x`` is the local crossing id of ``w0`` and ``h`` is the header of the locked candidate. ``λ`` thus counts to the crossing in which the last bit of the sender's word arrives. A lane whose words arrive whole, the sender's crossing ``n`` in crossing ``n + p``, has ``λ = p``. A lane whose stream is slipped by some bits, with the header of the sender's crossing ``n`` in the word of crossing ``n + p``, has ``λ = p + 1``.

The reference latency ``D`` is the ``RefLatency`` register as it stood at the last link reset or chip reset. Each lane is delayed by ``d = (D - λ) mod 16`` crossings, and ``d`` must lie between 0 and 7. A lane with ``d`` from 8 to 15 still locks, but it is out of range and is treated as unlocked. Its cells are zero, it does not show in ``LaneLock``, and its lock and loss are not counted. ``D`` must be at least the largest ``λ``, and every lane must deliver the sender's crossing ``n`` by crossing ``n + 15``. Otherwise a lane can pass the check with the cells of a crossing 16 earlier, because the header holds the crossing id modulo 16. Together with the range of ``d`` this puts every ``λ`` within 7 below ``D``.

After the delay every lane carries the same sender crossing. The sender's crossing ``n`` is handed on to calibration in the first cycle of crossing ``n + D + 2``, and we call that cycle the aligned cycle of crossing ``n``. A lane that locks on the words of crossing ``x`` contributes its cells from the crossing aligned in crossing ``x + 3 + d`` on. Its cells are zero before that.

A lane that loses lock on the words of crossing ``L`` is still locked for the crossing aligned in ``L + 1``, because the check of that crossing is made before the decision. The lane's word is used there if it passes the check, and a mismatch there is counted in ``XidMismatch`` and is one of the bad events of crossing ``L``. The lane's cells are zero from the crossing aligned in ``L + 2`` on. It locks again on the words of crossing ``L + LockGood`` at the earliest and contributes from the crossing aligned in ``L + LockGood + 3 + d`` on, with ``d`` taken from its new latency.

For example, let a locked lane with delay ``d`` of at least 1 repeat a word, so that its header in crossing ``r`` equals the one in crossing ``r - 1``, and let ``LockBad`` be 2 or more. The words of crossing ``r`` add one bad event and those of crossing ``r + 1`` none. The crossing aligned in ``r + 2 + d`` does not use the lane, because its delayed header was not good, and every crossing aligned from ``r + 3 + d`` on has a mismatch, which adds one bad event to the words of each crossing from ``r + 2 + d`` on. The lane thus loses lock on the words of crossing ``L = r + d + LockBad + 1``. Its new delay is ``d - 1``, so it contributes again from the crossing aligned in ``L + LockGood + 2 + d``.

Packet crossing id
~~~~~~~~~~~~~~~~~~

The block keeps an aligned crossing counter, the crossing id of the words that leave the delay. It is the crossing id of every packet and the value that the crossing-id check compares with. Normally the crossing aligned in crossing ``k`` gets the local crossing id of crossing ``k - 2`` minus ``D``, modulo 32, which is the id of its sender crossing. A counter reset in crossing ``y`` would renumber the ``D`` crossings still in flight. The counter therefore goes up by one for the crossings aligned in ``y + 2`` to ``y + D + 1``, and it restarts at 0 with the crossing aligned in ``y + D + 2``, the first sender crossing after the reset.

The exact rule follows. Let ``D_k`` be the ``D`` applied by the last link reset that acted in crossing ``k - 2`` or earlier, or 4 where there was none since the chip reset. The counter of the crossing aligned in crossing ``k`` is

1. 0 when a counter reset acted in crossing ``k - D_k - 2``,
2. otherwise one more than the counter of the crossing aligned in ``k - 1``, modulo 32, when a counter reset acted in any of the crossings ``k - D_k - 1`` to ``k - 2``,
3. otherwise the local crossing id of crossing ``k - 2`` minus ``D_k``, modulo 32.

Every counter reset is followed on its own. Two or more counter resets less than ``D + 2`` crossings apart therefore still give every crossing the id of its sender crossing, with 0 for the first sender crossing after each reset, and a locked lane does not mismatch.

After a link reset in crossing ``y`` the crossing aligned in ``y + 1`` still takes the old ``D``, and the new ``D`` applies from the crossing aligned in ``y + 2`` on. The crossing aligned in ``y + 1`` is taken from the delay line during crossing ``y``, before the new value reaches the aligner, and its cells are zero with the error flag because every lane dropped its lock in ``y``. Between the crossings aligned in ``y + 1`` and ``y + 2`` the id thus steps by ``1 + D_old - D_new``, modulo 32.

A link reset that changes ``D`` can act in a crossing ``z`` from ``y + 1`` to ``y + D_old`` after a counter reset in crossing ``y``, while the counter still goes up. The rules above then take ``D_k`` crossing by crossing, so the crossings aligned up to ``z + 1`` count under the old ``D`` and the later ones under the new ``D``. The counter restarts at 0 with the crossing aligned in ``y + D_new + 2`` when that is ``z + 2`` or later, and otherwise it does not restart for this counter reset. The ids equal those of the sender crossings again from the restart, or from the crossing aligned in ``z + 2`` where there is none. A lane that relocks before then can mismatch and lose lock again.

Crossing-id check
~~~~~~~~~~~~~~~~~

A lane's word is used in a crossing when the lane is locked with its delay in range, the delayed header was good, and the delayed header equals the aligned crossing counter modulo 16. A locked lane whose delayed header was good but fails the last test has a crossing-id mismatch. The mismatch is counted in ``XidMismatch`` and is a bad event of the lane (see `Lock and loss of lock`_). A lane that slips by a whole word keeps good headers but mismatches in each crossing, so it loses lock after ``LockBad`` crossings and relocks with its new latency by itself.

A word that is not used has its four codes forced to zero, and its module's packet of that crossing carries the error flag.

Link reset
~~~~~~~~~~

Let a link reset act in crossing ``y``. All lanes drop their lock, offset, latency, delay and offset counts, and no loss of lock is counted. The new ``D`` is taken from ``RefLatency`` as given in `When a write applies`_, and `Packet crossing id`_ gives the crossings that use it. The crossing aligned in crossing ``y + 1`` and all later ones have zero cells and the error flag on a lane until that lane has relocked. A clean lane locks on the words of crossing ``y + LockGood - 1``, unless a lower offset happens to step as often.

A counter reset does not touch the lanes. After a counter reset in crossing ``y`` a locked lane also takes a header of 0 as good in the words of crossing ``y + λ``, provided the words it needs were received. A searching lane has no such exception, and it neither counts nor locks until the counter reset is 16 crossings old (see `Lock and loss of lock`_).

Snapshot
~~~~~~~~

A snapshot sent in crossing ``y`` copies, for each lane, the last raw word received up to the end of crossing ``y``, whatever the state of the lane. It also copies the crossing id, bunch and orbit numbers of crossing ``y + 1``, in which the command acts. The copies are held in the ``Snap`` registers until the next snapshot.

Calibration and selection
-------------------------

The arithmetic below is exact, and a reference model must match it bit for bit. A right shift floors.

=====================  ===================================================================================
Quantity               Definition
=====================  ===================================================================================
Energy code            4-bit exponent ``e`` (bits 6:3) and 3-bit mantissa ``m`` (bits 2:0)
Linear value           22 bits, ``16 * m`` for ``e = 0``, otherwise ``16 * (8 + m) * 2^(e - 1)``
Gain                   12-bit unsigned, ``0x800`` is unity
Calibrated value       ``min((linear * gain) >> 11, 2^22 - 1)``
Recompressed code      code of ``calibrated >> 4`` with a 4-bit exponent, it never saturates
Module sum             24-bit sum of ``calibrated >> 4`` over the unmasked cells of the module
Module-sum code        code of the module sum with a 5-bit exponent and a 3-bit mantissa
Threshold              22 bits per cell
=====================  ===================================================================================

A value ``v`` is coded with floor rounding as follows. For ``v`` below 8 the code is ``v``. Otherwise, with the leading one of ``v`` at bit ``b``, the exponent is ``b - 2`` and the mantissa is bits ``b - 1`` to ``b - 3`` of ``v``. For example, a module sum of 1000 gives the code ``0x3F``. At unity gain every code comes back unchanged.

======  ======  ============  ================  =================
Code    Gain    Linear value  Calibrated value  Recompressed code
======  ======  ============  ================  =================
0x05    0x800   80            80                0x05
0x48    0x7FF   32768         32752             0x47
0x48    0x801   32768         32784             0x48
0x48    0xC00   32768         49152             0x4C
0x20    0x900   1024          1152              0x21
0x7F    0x001   3932160       1920              0x27
0x7F    0xFFF   3932160       4194303           0x7F
0x33    0x000   5632          0                 0x00
======  ======  ============  ================  =================

A cell is kept when its mask bit is clear and its calibrated value is at or above its threshold. A masked cell is never kept and adds nothing to the module sum. An unmasked cell below its threshold is not kept but still adds to the sum, which thus covers the whole unmasked module.

Packets
-------

Every enabled module yields exactly one packet per crossing. A packet is a bit stream, most significant bit first. Stream bit ``s`` is bit ``31 - (s mod 32)`` of word ``floor(s / 32)``, and word 0 leaves first. The first word has this layout:

=======  ===========  ===========================================================
Bits     Field        Description
=======  ===========  ===========================================================
31:27    crossing id  aligned crossing counter of the crossing
26       truncated    1 for the truncated packet
25       error        lane error in this crossing, or an earlier drop
24       spare        0
23:16    sum code     module-sum code
15:10    count        number of kept cells, 0 to 48
9:0      field 0      first 10 bits of field 0, zero when the count is 0
=======  ===========  ===========================================================

Field ``f`` (0 to ``count - 1``) is 13 bits, the 6-bit cell address followed by the 7-bit recompressed code, and it starts at stream bit ``22 + 13 * f``. Field 0 thus takes bits 9:0 of word 0 and bits 31:29 of word 1. In threshold mode the fields are in ascending cell address. The bits after the last field are zero up to the end of the word.

A packet whose truncation flag is clear takes ``ceil((22 + 13 * count) / 32)`` words, from 1 to 21, so a receiver frames the stream from the count alone.

When a packet does not fit its module's allocation it is replaced by the truncated packet. That packet is one word with the layout above, the truncation flag set, the error flag as for a full packet, the sum code, the count of the packet it replaces (the kept cells in threshold mode, ``N``, 12, 26 or 0 in the other modes), and zeros in bits 9:0.

The error flag is set when a word of the module was not used in this crossing (see `Crossing-id check`_). It is also set on the first packet of the module written after one of its truncated packets was dropped. A packet that is discarded or dropped again leaves that flag pending.

Allocation
----------

Every packet's fate is decided before any of its words is written. The decision uses the active settings, which change only at the buffer switch: the module enables, the reservations ``R[m]``, the caps ``C[m]`` and the lane count ``L``. A lane count of 0 is taken as 1 and one above 12 as 12, and both raise a configuration error.

The limits depend on ``L`` alone.

- ``T = min(384, 33L - 5)`` is the most words the buffer may hold.
- ``K`` is the fewest rows that carry ``T`` words when the first of them is a status row.
- ``H = K + 4`` is the truncation headroom (see `Validity and drops`_).
- ``P = T - sum(R[m])`` over the enabled modules is the pool, and ``E`` is the number of enabled modules.

=========  ============  ====  ====
``L``      ``T``         K     H
=========  ============  ====  ====
1          28            32    36
2          61            33    37
3          94            33    37
4          127           33    37
5 to 11    ``33L - 5``   33    37
12         384           33    37
=========  ============  ====  ====

Decision rule
~~~~~~~~~~~~~

The occupancy ``o[m]`` of module ``m`` counts the words decided for it and not yet drained to the output. Its pool use is ``u[m] = max(0, o[m] - R[m])``. ``U`` is the sum of ``u[m]`` over the enabled modules and ``O`` is the sum of ``o[m]`` over all modules.

The three decisions of a crossing are taken in grant order ``s``, ``s + 1``, ``s + 2`` modulo 3. The start ``s`` is 0 for the crossing aligned in crossing 2, the first one after a chip reset, and for the first crossing decided after a buffer switch. It advances by one with each crossing that is decided, a crossing with no module enabled included, and a flushed crossing leaves it alone. For module ``m`` with a packet of ``w`` words, in grant order:

1. A disabled module sends nothing and nothing is counted.
2. During a buffer reset the packet is flushed (see `Buffer reset`_).
3. The full packet is accepted when ``O + w <= T`` and either ``o[m] + w <= R[m]``, or both ``max(0, o[m] + w - R[m]) <= C[m] - H`` and ``U - u[m] + max(0, o[m] + w - R[m]) <= P - E * H``.
4. Otherwise the truncated packet is accepted when ``O + 1 <= T`` and either ``o[m] + 1 <= R[m]``, or both ``max(0, o[m] + 1 - R[m]) <= C[m]`` and ``U - u[m] + max(0, o[m] + 1 - R[m]) <= P``.
5. Otherwise the packet is dropped.

The comparisons are signed, so a negative ``C[m] - H``, ``P`` or ``P - E * H`` rejects any packet that needs it. An accepted packet adds its words to ``o[m]`` before the next module in grant order is decided. Within a crossing the packets are written and sent in module order, whatever the grant order.

In any configuration ``O`` stays within ``T`` and ``o[m]`` within ``R[m] + C[m]``. A module whose packet fits its reservation (``o[m] + w <= R[m]``) is never truncated while ``sum(R[m])`` is at most ``T``.

A full packet that needs the pool must leave ``H`` words of its module's cap and ``E * H`` words of the pool unused. Only truncated packets take those words.

Decision timing
~~~~~~~~~~~~~~~

We write ``r(n)`` for the first row that can carry the sender's crossing ``n``, which is row ``n + D + 6`` (see `Output rows`_). The decisions for crossing ``n`` see all decisions of earlier crossings. They see the words drained by the rows up to and including row ``r(n) - 4``, and none drained by row ``r(n) - 3`` or later.

Validity and drops
~~~~~~~~~~~~~~~~~~

A configuration is valid when ``C[m] >= H`` for every enabled module, ``sum(R[m]) + E * H <= T`` over the enabled modules, and the lane count is between 1 and 12. Otherwise ``ConfigError`` says why. With the limits above a valid configuration needs at least ``E + 1`` lanes, so one lane carries no module at all. Reservations of 128, 128 and 128 are invalid, and so are three enabled modules on 3 lanes.

Under a valid configuration no packet is dropped. We count the words that a decision cannot yet see drained, and the headroom has to hold them and the next truncated packet.

- A word of crossing ``k`` becomes visible in row ``r(k)`` for modules 0 and 1 and in row ``r(k) + 1`` for module 2. At most ``T`` words are buffered, every word ahead of it is visible by then, and each later row carries as many of them as it has lanes. The word has therefore left by the ``K``-th row counted from its visibility row.
- The decisions for crossing ``n`` see the drains up to row ``r(n) - 4``. A module's words of the last ``K + 2`` crossings (modules 0 and 1) or ``K + 3`` crossings (module 2) can thus still count in ``o[m]``.
- Cap. After the module's last full packet, or the buffer switch, ``u[m]`` was at most ``C[m] - H``. Each later crossing added at most one truncated word and at most ``K + 3`` of them still count, so ``u[m]`` is at most ``C[m] - H + K + 3`` before the decision. The truncated packet fits the cap when ``H >= K + 4``.
- Pool. After the last full packet that needed the pool, or the buffer switch, ``U`` was at most ``P - E * H``. Since then each enabled module has added at most ``K + 3`` words that still count, and each module ahead in the grant order one more word of the current crossing. ``U`` is thus at most ``P - E * H + E * (K + 4) - 1`` before the decision, and the truncated packet fits the pool when ``H >= K + 4``.
- Total. Every ``o[m]`` is at most ``R[m] + u[m]`` and ``U`` never exceeds ``P``. A truncated packet that fits its reservation or passes the pool test therefore also passes ``O + 1 <= T``.

``K + 4`` is the smallest headroom that this argument supports. Modules 0 and 1 alone would need ``K + 3``, but one ``H`` serves every module, and the words of module 2 become visible a row later.

A dropped packet is missing from the output. It is counted in ``Drops[m]``, it sets the sticky overflow status, and the module's next written packet carries the error flag.

Output rows
-----------

In every crossing from crossing 2 on the block sends one row of output words, with ``out_strobe`` high in the first cycle of the crossing. Rows are numbered from the chip reset, and row ``i`` leaves in crossing ``i + 2``. Word ``k`` of the row goes on lane ``k`` for ``k < L``, and lanes ``L`` and above carry the idle word ``0x0000FC00``. The idle word has the count field 63, which no packet uses.

Every row whose number is a multiple of 8 is a status row. Its lane 0 carries the status word, even in the middle of a packet, and the buffered words start at lane 1. The other lanes of a row take the buffered words in order, as many as there are lanes. A lane for which the buffer has no word carries the idle word. A packet is visible to the output only once all its words are in the buffer, so an idle word only ever appears where a packet's first word could. With an empty buffer the packets of modules 0 and 1 of the sender's crossing ``n`` can start in row ``r(n)`` and the packet of module 2 in row ``r(n) + 1``.

=======  ==============  ==============================================================
Bits     Field           Description
=======  ==============  ==============================================================
31:24    sync            ``0xBC``
23:20    lanes           the active ``OutLanes`` value as written, 0 and 13 to 15 too
19       overflow        sticky overflow status, ``Status`` bit 1
18       config error    configuration error status, ``Status`` bit 0
17       unlocked        a module enabled in the active settings has a lane whose ``LaneLock``
                         bit is clear
16       applied         1 in the switch row only
15:10    count           62
9        uncorrectable   uncorrectable buffer word, ``Status`` bit 5
8:5      start lane      lane of the first word of the row whose voted start bit is set, 1 to 11,
                         or 0 if the row carries no packet start
4:0      index           row number / 8, modulo 32
=======  ==============  ==============================================================

Bits 19 to 17 and bit 9 are taken from their registers and settings as they stand in the cycle before the row's ``out_strobe``.

A receiver finds status rows by their position, checks the sync pattern and skips their lane 0. It frames the packets by the count of each first word and skips idle words, which only appear where a first word could. The start lane lets it check that framing and regain it after a double error has corrupted a count (see `Buffer ECC`_). At every status row whose start lane ``s`` is not 0, the first packet start of the row is at lane ``s``. A receiver whose framing puts the first start of that row at another lane, or puts none in it, drops the packet it is assembling and frames on from lane ``s`` as a packet start. The words between the corrupted count and that lane are lost to the receiver, and every packet from lane ``s`` on is framed correctly again. At one lane a status row carries no data word, so its start lane is always 0 and it gives no point to re-frame. At two lanes only lane 1 can hold a start.

Buffer reset
~~~~~~~~~~~~

Let a buffer reset be sent in crossing ``y``. We call row ``y``, which leaves in crossing ``y + 2``, the reset row ``B``.

- The packet that started before row ``B`` and still has words left is finished. Rows from ``B`` on carry its remaining words in the usual lanes and nothing else. It ends at the word before the next buffered word whose voted start bit is set, or at the last buffered word, so a corrupted count in its first word does not change it. The row that carries its last word, or row ``B`` when no packet has words left, is the finish row ``F``.
- The switch row ``S`` is the first status row after ``F``. Row ``S`` carries its status word with ``applied`` set and the new lane count, and idle words on the other lanes. Rows after ``S`` use the new lane count.
- The staged enables, reservations, caps and lane count become active for the crossings with ``r(n) >= S + 3``, which are the first to appear after the switch. The occupancy is zero for them and the grant start is 0 for the first of them.
- Every crossing with ``B + 2 <= r(n) <= S + 2`` is flushed, and its packets are counted in ``Discards[m]``.
- Every other packet that had not started before row ``B`` is discarded from the buffer and counted in ``Discards[m]``. It has also been counted in ``Packets[m]`` or ``Truncations[m]`` at its decision.

A buffer reset sent while the previous one is still under way moves ``B`` forward, and the switch waits for the first status row after both ``F`` and the new ``B``. A reset whose row ``B`` is the pending ``S`` is still under way, so it moves the switch to the next status row. The flush then runs from the first reset row plus 2 to the final ``S + 2``. The status rows keep their numbering through a buffer reset.

Each packet of an enabled module thus ends in one way only: sent in full or truncated, dropped, flushed, or discarded from the buffer.

Buffer ECC
~~~~~~~~~~

Every buffered word is stored as a 48-bit entry. The 32 data bits carry 7 check bits of a single-error-correcting, double-error-detecting code, and the module tag and the start bit of the word are stored in three copies each.

=======  ================================================================
Bits     Entry field
=======  ================================================================
31:0     data
38:32    check bits, check bit ``i`` at bit ``32 + i``
40:39    module tag, copy 0
42:41    module tag, copy 1
44:43    module tag, copy 2
45       start bit, copy 0
46       start bit, copy 1
47       start bit, copy 2
=======  ================================================================

Data bit ``j`` has the 7-bit column ``h[j]``, the ``j``-th value of weight three in ascending order, and check bit ``i`` is the parity of the data bits whose column has bit ``i`` set. The columns of data bits 0 to 31 are ``0x07 0x0B 0x0D 0x0E 0x13 0x15 0x16 0x19 0x1A 0x1C 0x23 0x25 0x26 0x29 0x2A 0x2C 0x31 0x32 0x34 0x38 0x43 0x45 0x46 0x49 0x4A 0x4C 0x51 0x52 0x54 0x58 0x61 0x62``. The syndrome of a read entry is the check bits computed from its data, exclusive-or its stored check bits.

=============================  ===================================  ===============
Syndrome                       Data sent                            Event
=============================  ===================================  ===============
0                              as stored                            none
``h[j]``                       as stored with bit ``j`` inverted    corrected
one bit set                    as stored                            corrected
any other value                as stored                            uncorrectable
=============================  ===================================  ===============

So every single flipped data or check bit is corrected, and every two flipped code bits are detected as uncorrectable. The module tag and the start bit are the majority of their copies, bit by bit. Every use of them takes the voted value: the words drained per module, the framing of the output, the end of a packet finished at a buffer reset and the count of discarded packets. An entry whose copies are not all equal is outvoted, and the event is counted as corrected. Two flipped copies of one bit, or three or more flipped code bits, are outside what the code corrects, and their outcome is not specified.

A word is popped when a row carries it, the words of a packet finished at a buffer reset included. Each popped word is counted once. A word with an uncorrectable syndrome adds 1 to ``EccUncorrectable`` and sets ``Status`` bit 5. Any other word with a corrected syndrome or disagreeing copies adds 1 to ``EccCorrected``. The counters and ``Status`` bit 5 change at the end of the cycle of the ``out_strobe`` of the row that carried the word, so a read in any later cycle includes that word and a read in that cycle or before it does not. Words that a buffer reset discards are never popped and never counted. The data flops of the buffer have no reset, and only popped words are decoded.

Injection
~~~~~~~~~

``EccInject`` flips chosen bits of one word as it is written into the buffer, so software and tests can check the code on a running system. In every crossing the packets of modules 0 and 1 are written as one write group in cycle ``a + 9`` and the packet of module 2 as a second group in cycle ``a + 10``. A packet that is flushed or dropped is not written, and a cycle with no packet written has no group. A group that arrives while the buffer discards after a buffer reset, from the ``out_strobe`` of the finish row ``F`` to the cycle before the ``out_strobe`` of the switch row ``S`` (see `Buffer reset`_), is discarded with the buffered words. Such a group is not written, leaves the write address where it is and is never hit by an injection. The words of a group are numbered from 0, the packet of the lower module first, so the packet of module 1 starts at 0 when module 0 writes none. A truncated packet is one word.

An armed injection acts on the first write group written after its commit cycle that has a word at ``index``. In that word it flips entry bits as follows, and the word is stored with the flips.

- With ``two`` clear, entry bit ``first`` is flipped, and a value above 47 flips nothing.
- With ``two`` set, code bits ``first`` and ``second`` are flipped. A field above 38 flips nothing, and two equal fields flip one bit.

``armed`` clears at the end of the cycle in which the injection acts. A write of byte 3 committed in that same cycle wins, and the register takes the written value. An injection armed with an ``index`` of 42 or more never acts. A buffer reset does not change the register, and because no group is written during a flush, an injection armed then acts on the first group after the switch.

Word ``w`` of a write group is stored at buffer address ``(t + w) mod 384``, where ``t`` is the number of words written since the chip reset. Address ``x`` is held in bank ``x mod 12``, row ``x div 12``. A buffer reset drops the buffered words and leaves the write address where it is, and so does a group discarded with them.

Latency
-------

The sender's crossing ``n`` is aligned in crossing ``n + D + 2``. With an empty buffer its first word leaves with the ``out_strobe`` of crossing ``n + D + 8``, 12 cycles after the aligned cycle, and the packet of module 2 alone leaves two cycles later. The last input word of the crossing arrives in crossing ``n + D`` on a lane whose ``λ`` equals ``D``, and from it to the first output word the latency is:

=========================================  ======
Last input word                            Cycles
=========================================  ======
in the second cycle of its crossing        15
in the first cycle of its crossing         16
=========================================  ======

Each crossing by which ``D`` exceeds the largest ``λ`` adds two cycles. With ``T`` words buffered a packet's first word has at most ``T - 1`` words ahead of it and ``K`` rows carry ``T`` words, so it leaves at most 32 rows (64 cycles) later than with an empty buffer. At any lane count, a word written to the buffer therefore leaves at the latest in the ``K``-th row counted from the first row sampled after its write, which is within ``2K + 2`` cycles of the write, unless a buffer reset discards it.

Resets
------

``rst_n`` resets every flop of the block, the register file included. Its release is synchronized, and the block leaves reset two cycles after ``rst_n`` rises. The block has one clock domain and ``rst_n`` is its only hardware reset, so no part of the block is ever in reset alone. While the block is in reset no port accepts a transfer. The I2C target acknowledges nothing and leaves SDA released, fast-command words and lane words are ignored, and ``out_strobe`` is low. A START on I2C or a strobe in the first cycle after reset is handled normally.

The three soft resets each touch one part of the block. Apart from applying the reference latency and the staged settings, none of them changes a register, a counter or a status bit. The crossing phase runs on through a soft reset, so a weight or bias commit held for the autoencoder is written at its usual cycle whatever reset acts meanwhile.

=============  ================================================  ==============================================
Reset          Clears                                            Keeps running
=============  ================================================  ==============================================
Counter reset  crossing id and bunch number                      input lanes, which keep their lock, and the
                                                                 crossings in flight, which keep their ids
Link reset     lock, bit offset, latency and delay of every      everything else. Packets carry the error flag
               input lane. The reference latency is applied.     until the lanes have relocked.
Buffer reset   every packet that has not started on the output   input path, counters, the packet already on
               and every packet decided until the switch. The    the output, which finishes, and the status-row
               staged settings are applied at the switch.        numbering
=============  ================================================  ==============================================

Registers
---------

Every access is one byte at a 16-bit address. A read returns the byte as it stands in the cycle of its read request, and a write takes effect at the end of its commit cycle. Registers wider than a byte are little-endian, with byte 0 at the lowest address. Bits above a register's width read as 0 and are ignored on write. All other addresses are unmapped. An access to one of them is acknowledged, a read returns 0 and a write is ignored. The C header ``sw/gdk_conc_regs.h`` gives every address, mask and shift.

Access is ``RW``, ``RO``, ``W1C`` (write 1 to clear) or ``RL`` (read only, latched on the read of byte 0). Every ``RW`` register is held in three copies with a majority vote, and the copies are rewritten with the voted value in each cycle. Status bits, counters and the snapshot are single copies.

===================  =====================  =====  ======  ============  ===============================================
Address              Name                   Bytes  Access  Reset         Description
===================  =====================  =====  ======  ============  ===============================================
``0x0000``           ``ChipId``             1      RO      ``0x47``      Chip identifier
``0x0001``           ``Revision``           1      RO      ``0x03``      Design revision
``0x0002``           ``Build``              1      RO      build         Modes built, see the fields below
``0x0010``           ``Enable``             1      RW      ``0x07``      Module enables, bit ``m``, staged
``0x0011``           ``OutLanes``           1      RW      12            Output lane count ``L``, bits 3:0, staged
``0x0012``           ``RefLatency``         1      RW      4             Reference latency ``D``, bits 3:0
``0x0013``           ``LockGood``           1      RW      4             Good headers to lock, bits 3:0
``0x0014``           ``LockBad``            1      RW      4             Bad events to lose lock, bits 3:0
``0x0015``           ``Mode``               1      RW      ``0x00``      Mode of every module
``0x0016``           ``BcCount``            1      RW      16            Best-choice count ``N``, bits 4:0
``0x0017``           ``RptPeriod``          1      RW      1             Repeater period ``k`` in crossings
``0x0018``           ``EccInject``          4      RW      0             Buffer ECC injection, see `Injection`_
``0x001C``           ``AeSelect``           1      RW      ``0x00``      Autoencoder select, bit ``m``
``0x001D``           ``AeWidth``            1      RW      4             Latent width ``W``, bits 3:0
``0x001E``           ``AeShift1``           1      RW      0             ``Shift1``, bits 3:0
``0x001F``           ``AeShift2``           1      RW      0             ``Shift2``, bits 4:0
``0x0020 + 2m``      ``Reservation[m]``     2      RW      64            ``R[m]``, 9 bits, staged
``0x0028 + 2m``      ``Cap[m]``             2      RW      96            ``C[m]``, 9 bits, staged
``0x0030 + 8m``      ``Mask[m]``            6      RW      0             Bit ``c`` masks cell ``c``
``0x0100 + 2i``      ``Gain[i]``            2      RW      ``0x800``     Gain of cell ``i = 48m + c``, 12 bits
``0x0400 + 4i``      ``Threshold[i]``       4      RW      ``0x3FFFFF``  Threshold of cell ``i``, 22 bits
``0x0800``           ``Status``             1      W1C     ``0x00``      Status bits
``0x0801``           ``ConfigError``        1      RO      ``0x00``      Configuration error causes
``0x0802``           ``Upsets``             2      RL      0             Corrected upsets
``0x0808``           ``LaneLock``           5      RL      0             Bit ``i`` set while lane ``i`` is locked in range
``0x0810``           ``Xid``                1      RO      0             Live local crossing id, 5 bits
``0x0812``           ``Bunch``              2      RL      0             Live bunch number, 12 bits
``0x0814``           ``Orbit``              4      RL      0             Live orbit number
``0x0818``           ``FcErrors``           2      RL      0             Invalid fast-command words
``0x081A``           ``PhaseErrors``        2      RL      0             Missing or off-phase strobes
``0x081C``           ``XidMismatch``        2      RL      0             Lane words with a crossing-id mismatch
``0x0820``           ``EccCorrected``       2      RL      0             Popped buffer words corrected or outvoted
``0x0822``           ``EccUncorrectable``   2      RL      0             Popped buffer words with an uncorrectable error
``0x0840 + 0x20m``   ``Packets[m]``         4      RL      0             Full packets accepted
``0x0844 + 0x20m``   ``Truncations[m]``     4      RL      0             Truncated packets accepted
``0x0848 + 0x20m``   ``Drops[m]``           2      RL      0             Truncated packets dropped
``0x084A + 0x20m``   ``Discards[m]``        2      RL      0             Packets flushed or discarded by a buffer reset
``0x084C + 0x20m``   ``LockLoss[m]``        2      RL      0             Lanes that lost a lock in range
``0x084E + 0x20m``   ``Relock[m]``          2      RL      0             Lanes that locked in range
``0x0900 + 4i``      ``SnapWord[i]``        4      RL      0             Raw word of lane ``i``, 0 to 35
``0x0990``           ``SnapBunch``          2      RL      0             Bunch number at the snapshot
``0x0994``           ``SnapOrbit``          4      RL      0             Orbit number at the snapshot
``0x0998``           ``SnapXid``            1      RO      0             Crossing id at the snapshot
``0x1000 + w``       ``AeConvWeight[w]``    1      RW      0             ``K[f][k][i][j]`` with ``w = 27f + 9k + 3i + j``, bits 5:0
``0x1100 + 2f``      ``AeConvBias[f]``      2      RW      0             ``B1[f]``, 16 bits
``0x1200 + w``       ``AeDenseWeight[w]``   1      RW      0             ``V[n][o]`` with ``w = 32n + o``, bits 5:0
``0x1400 + 2n``      ``AeDenseBias[n]``     2      RW      0             ``B2[n]``, 16 bits
===================  =====================  =====  ======  ============  ===============================================

``m`` runs from 0 to 2, ``c`` from 0 to 47, ``f`` from 0 to 7, ``n`` from 0 to 15 and ``i`` and ``w`` as stated. The weights and biases of the autoencoder are two's complement and are held in the default build only. In the minimal build their addresses are unmapped.

=================  =====  =================================================================
Register           Bits   Field
=================  =====  =================================================================
``Build``          0      best-choice mode built
``Build``          1      super-trigger-cell mode built
``Build``          2      repeater mode built
``Build``          3      autoencoder mode built
``Mode``           1:0    module 0, threshold 0, best choice 1, super trigger cell 2,
                          repeater 3
``Mode``           3:2    module 1
``Mode``           5:4    module 2
``AeSelect``       2:0    bit ``m`` puts module ``m`` in the autoencoder mode, whatever
                          ``Mode`` holds
``EccInject``      5:0    ``index``, word of the write group, 0 to 41
``EccInject``      13:8   ``first``, entry bit
``EccInject``      21:16  ``second``, entry bit, used with ``two``
``EccInject``      24     ``armed``, cleared when the injection acts
``EccInject``      25     ``two``, flip two code bits
``Status``         0      configuration error, live, any bit of ``ConfigError``
``Status``         1      buffer overflow, sticky, set by a drop
``Status``         2      crossing phase fixed, live
``Status``         3      lock lost, sticky, set when a lane loses lock in range, as
                          ``LockLoss`` counts it
``Status``         4      fast-command error, sticky, set by an invalid word or a phase error
``Status``         5      uncorrectable buffer word, sticky, set when a popped word has an
                          uncorrectable syndrome
``ConfigError``    0      an enabled module has ``C[m] < H``
``ConfigError``    1      ``sum(R[m]) + E * H > T`` over the enabled modules
``ConfigError``    2      a module's mode is not built
``ConfigError``    3      lane count outside 1 to 12
``ConfigError``    4      best-choice count outside 1 to 16
``ConfigError``    5      repeater period 0
``ConfigError``    6      latent width ``W`` outside 1 to 8
=================  =====  =================================================================

``ConfigError`` bits 0, 1 and 3 are computed from the staged enables, lane count, reservations and caps, with ``T`` and ``H`` for the staged lane count as the allocator takes it (0 as 1, above 12 as 12), and software sees a bad setting before it applies it. ``ConfigError`` and ``Status`` bit 0 show a write from the second cycle after its commit cycle. ``Build`` reads ``0x0F`` in the default build and ``0x00`` in the minimal build.

Multi-byte registers
~~~~~~~~~~~~~~~~~~~~

A write to any byte but the highest of a multi-byte register goes into a shadow byte. The write of the highest byte commits the whole register in one cycle, from the shadow bytes and the byte written, and the logic never sees a half-written value. The highest byte of a threshold carries no bits, and writing it commits bytes 0 to 2 from the shadow. The shadow is shared by all registers and indexed by byte position, so the bytes of one register must be written without a lower byte of another register in between. The usual auto-increment write does that. The commit cycle of a multi-byte write is the commit cycle of its highest byte.

A read of byte 0 of an ``RL`` register returns byte 0 of the current value and copies the whole value into a holding register. Reads of the higher bytes return the holding register, which keeps the bytes of one value together. The holding register is shared, so software reads byte 0 first and finishes one value before it starts the next. A value read in cycle ``t`` contains every event up to cycle ``t - 1``.

Counters and status
~~~~~~~~~~~~~~~~~~~

The counters wrap and are cleared only by a chip reset. Each adds the number of events of a cycle. ``LockLoss[m]``, ``Relock[m]`` and ``XidMismatch`` count lanes, and each lock in range counts as a relock, the first lock after a chip or link reset included. ``Upsets`` adds, in each cycle, the number of triplicated registers whose copies disagree. A register that disagrees for one cycle counts once, three cycles later, and two registers upset in the same cycle count two. ``Xid``, ``Bunch`` and ``Orbit`` show the values of the crossing in which they are read.

Each event is taken in the cycle given below, and the counter, sticky bit or ``LaneLock`` bit changes at the end of that cycle, so a read from the next cycle on shows it. Writing 1 to a sticky bit clears it and writing 0 leaves it.

=======================================  =====================================================  ===================================
Register                                 Event                                                  Cycle
=======================================  =====================================================  ===================================
``Packets[m]``, ``Truncations[m]``,      decision for the crossing whose aligned cycle is       ``a + 8``
``Drops[m]``, ``Status`` bit 1           ``a``, all three modules
``Discards[m]``                          flush of the crossing whose aligned cycle is ``a``     ``a + 8``
``Discards[m]``                          packets discarded from the buffer, in one cycle        first cycle of crossing ``F + 3``
``LaneLock``                             lock in range, or loss of it, on the words of          second cycle of crossing ``x + 1``
                                         crossing ``x``
``Relock[m]``                            lock in range on the words of crossing ``x``           first cycle of crossing ``x + 2``
``LockLoss[m]``, ``Status`` bit 3        loss of a lock in range on the words of crossing       first cycle of crossing ``x + 2``
                                         ``x``
``XidMismatch``                          mismatch in the crossing whose aligned cycle is ``a``  ``a + 1``
``FcErrors``, ``Status`` bit 4           invalid word with the strobe in the first cycle of     second cycle of that crossing
                                         a crossing
``PhaseErrors``, ``Status`` bit 4        crossing without a strobe in its first cycle           second cycle of that crossing
``PhaseErrors``, ``Status`` bit 4        strobe in the second cycle of a crossing               first cycle of the next crossing
``EccCorrected``, ``EccUncorrectable``,  popped word                                            see `Buffer ECC`_
``Status`` bit 5
=======================================  =====================================================  ===================================

``F`` is the finish row of a buffer reset (see `Buffer reset`_).

When a write applies
~~~~~~~~~~~~~~~~~~~~

Let ``t`` be the commit cycle of a write and ``a`` the aligned cycle of a crossing (see `Latency and delay`_). A read returns the written value from cycle ``t + 1`` on, for every register.

====================================  ===================================================================
Register                              A write applies to
====================================  ===================================================================
``Enable``, ``OutLanes``,             the next buffer switch whose row ``S`` has ``t`` before the
``Reservation``, ``Cap``              first cycle of crossing ``S + 1``, and later writes wait for the
                                      next buffer reset
``RefLatency``                        the next link reset that acts in a crossing beginning after ``t``
``LockGood``, ``LockBad``             every lane decision from cycle ``t + 2`` on
``Mode``, ``BcCount``, ``RptPeriod``  every crossing with ``a >= t + 2``, every module included
``AeSelect``, ``AeWidth``,            every crossing with ``a >= t + 2``, every module included
``AeShift1``, ``AeShift2``
``AeConvWeight``, ``AeConvBias``      every crossing with ``a >= t - 1``
``AeDenseWeight``, ``AeDenseBias``    every crossing with ``a >= t - 3``
``Mask``                              every crossing with ``a >= t + 2``, for selection and the sum
``Gain``                              every crossing with ``a >= t + 2``
``Threshold``                         every crossing with ``a >= t``
``EccInject``                         the first write group written after cycle ``t`` that has a word at
                                      ``index``
``Status``                            the end of cycle ``t``
====================================  ===================================================================

A crossing therefore never mixes two settings of a gain, threshold or mask. A read of a staged register returns the staged value, not the active one.

The autoencoder reads its convolution weights and biases in two cycles of a crossing and its dense weights and biases in two later ones, and a weight or bias must not change between the two. A weight or bias commit is therefore held until the end of the first cycle after ``t`` that begins a crossing, and the weight set takes it there, so the rows above hold whatever the phase of ``t``. One crossing may thus use the new convolution set with the old dense set, and software that loads a whole set either clears ``AeSelect`` first or accepts that crossings during the load mix the two sets. Two weight or bias commits must be at least three cycles apart. An I2C byte takes far longer, so they never meet. Before the first fast-command strobe no crossing begins, and a commit is written into the weight set at the end of the cycle after ``t``.

Reset
~~~~~

A chip reset sets every register to its reset value, clears the counters, status bits and snapshot words, and clears the shadow and holding registers. After it, ``D`` is 4 until the first link reset.

Modes
-----

The mode is chosen per module in ``Mode`` and travels with the crossing, so one crossing is packed in one mode per module and the three modules may be in three different modes. Every mode gives exactly one packet per enabled module per crossing, with the header, sum code and count of `Packets`_, and every packet goes through the same allocation and the same truncation. The module sum covers the unmasked cells in every mode. Thresholds apply in threshold mode only.

========================  ======================================  ===================================  =================
Mode                      Fields                                  Count                                Words
========================  ======================================  ===================================  =================
Threshold                 kept cells, ascending address           kept cells, 0 to 48                  1 to 21
Best choice               the first ``N`` cells in rank order     ``N``, 1 to 16                       2 to 8
Super trigger cell        one per group of four cells             12                                   6
Repeater, sending         48 raw codes in 26 fields               26                                   12
Repeater, not sending     none                                    0                                    1
Autoencoder               16 latent values of ``W`` bits          ``ceil(16 W / 13)``, 2 to 10         2 to 5
========================  ======================================  ===================================  =================

A set bit of ``AeSelect`` puts its module in the autoencoder mode, and ``Mode`` then does not matter for it. ``AeSelect``, ``AeWidth``, ``AeShift1`` and ``AeShift2`` travel with the crossing like ``Mode``. A ``W`` of 0 is taken as 1 and one above 8 as 8, and either sets ``ConfigError`` bit 6.

A ``Mode`` value whose mode is not built selects threshold mode for that module and sets ``ConfigError`` bit 2. So does a set ``AeSelect`` bit in the minimal build, which holds ``AeSelect``, ``AeWidth``, ``AeShift1`` and ``AeShift2`` like the default build and sets ``ConfigError`` bit 6 by the same rule. The ``Build`` register tells which modes are built.

Best choice
~~~~~~~~~~~

The unmasked cells of the module are ranked by recompressed code, the highest first, and cells with equal codes by address, the lowest first. Masked cells are never chosen, and unmasked cells of code 0 are. The packet has the count ``N``, which is ``BcCount`` with 0 taken as 1 and values above 16 taken as 16. Both out-of-range values set ``ConfigError`` bit 4. Field ``f`` carries the cell of rank ``f``, with the same address and code layout as in threshold mode. When fewer than ``N`` cells are unmasked, the fields after the last of them are empty and carry address 63 and code 0.

Super trigger cell
~~~~~~~~~~~~~~~~~~

Field ``j`` (0 to 11) covers the four cells ``4j`` to ``4j + 3`` of lane word ``j``. The group sum is the sum of ``calibrated >> 4`` over the unmasked cells of the group, at most 20 bits. It is coded like the module sum, with a 5-bit exponent, a 3-bit mantissa and floor rounding. The index is the position (0 to 3) of the cell with the largest calibrated value in the group, where a masked cell counts as 0 and the lowest position wins a tie.

=======  ==========  ================================
Bits     Field       Description
=======  ==========  ================================
12:5     sum code    code of the group sum
4:3      index       position of the largest cell
2:0      zero
=======  ==========  ================================

Repeater
~~~~~~~~

The block keeps one repeater count ``c`` over the aligned crossings, whatever the modes. It is 0 for the first crossing aligned after a chip reset and for every crossing whose aligned crossing counter restarts at 0 by rule 1 of `Packet crossing id`_, which is the first sender crossing after each counter reset. For every other aligned crossing it is ``c + 1`` of the crossing before, or 0 where that reaches ``k``. Here ``k`` is the crossing's own ``RptPeriod``, with 0 taken as 1 and setting ``ConfigError`` bit 5. With a fixed ``k`` the sending crossings are thus the sender crossings whose number since the last counter reset is a multiple of ``k``. A link reset that changes ``D`` skips or repeats sender crossings, and the count goes on over the aligned crossings as they come, so a counter reset should follow it where the sending crossings matter.

In a crossing with ``c = 0`` a module in repeater mode sends its 48 aligned 7-bit codes, count 26. The code of cell ``i`` takes stream bits ``22 + 7i`` to ``28 + 7i``, most significant bit first, and the two bits after cell 47 are zero. The codes are those of the lane words after the aligner, so a lane that is not used in the crossing gives codes 0 and the error flag, as in every mode. Masks and gains do not change the codes. In every other crossing the module sends the packet with count 0, one word with its header and sum code.

Autoencoder
~~~~~~~~~~~

A module in the autoencoder mode sends 16 latent values of a small quantized network instead of its cells. The network has a fixed shape, and its weights, biases and shifts are settings shared by the three modules. The latent width ``W`` (1 to 8) sets the count and the length of the packet.

=======  ===  ===  ===  ===  ===  ===  ===  ===
``W``    1    2    3    4    5    6    7    8
=======  ===  ===  ===  ===  ===  ===  ===  ===
Count    2    3    4    5    7    8    9    10
Words    2    2    3    3    4    4    5    5
=======  ===  ===  ===  ===  ===  ===  ===  ===

The count is ``ceil(16 W / 13)``. Latent ``n`` takes stream bits ``22 + W n`` to ``21 + W (n + 1)``, most significant bit first, so latent 0 starts in field 0. The bits after latent 15 are zero up to the end of the last field. Like the other modes, the packet goes through the usual allocation and may be truncated.

Twelve output lanes carry 95 words in eight rows, since a status row has 11 free slots. Three modules in the mode therefore fit twelve lanes with ``W`` up to 4, at 9 words a crossing. From ``W = 5`` on they need 12 or 15 words a crossing, the buffer fills and the allocator truncates packets.

The arithmetic below is exact. Products and sums are never rounded, a right shift floors, and a shift of a negative value stays negative.

=====================  =====================================================================================
Step                   Definition
=====================  =====================================================================================
Input                  the 48 recompressed codes of the module as unsigned values, 0 for a masked cell
Pixels                 cell ``c`` is pixel ``p(k, y, x)`` of channel ``k = c div 16``, row ``y = (c mod 16) div 4``,
                       column ``x = c mod 4``, and ``p`` is 0 for a row or column of 4
Convolution weights    ``K[f][k][i][j]``, 6-bit signed, filter ``f`` 0 to 7, channel ``k``, tap row and column
                       ``i`` and ``j`` 0 to 2, 216 in all
Convolution            ``s[4f + 2u + v] = B1[f] + sum over k, i, j of K[f][k][i][j] * p(k, 2u + i, 2v + j)``
                       for ``u`` and ``v`` 0 or 1, 32 sums, each within 19 bits signed
First activation       ``h[o] = min(max(s[o], 0) >> Shift1, 255)``
Dense weights          ``V[n][o]``, 6-bit signed, latent ``n`` 0 to 15, input ``o`` 0 to 31, 512 in all
Dense layer            ``d[n] = B2[n] + sum over o of V[n][o] * h[o]``, each within 20 bits signed
Latent                 ``z[n] = min(max(d[n] >> Shift2, 0), 2^W - 1)``
=====================  =====================================================================================

================  =====  =======================================================
Setting           Bits   Range
================  =====  =======================================================
``K``, ``V``      6      -32 to 31, two's complement
``B1``, ``B2``    16     -32768 to 32767, two's complement, at the scale of the sum
``Shift1``        4      0 to 15
``Shift2``        5      0 to 31
``W``             4      1 to 8
================  =====  =======================================================

The padding adds one zero row below and one zero column to the right of every channel, so a filter at stride 2 gives two rows and two columns of outputs. A convolution sum has at most 27 products, each at most ``127 * 32``, which with the bias stays within 19 bits. A dense sum has 32 products of at most ``255 * 32``, within 20 bits with the bias.

In this example every cell of the module has code 2 and none is masked. Filter 0 has all 27 weights at 1 and ``B1[0] = -20``, and every other weight and bias is 0. The convolution sums of filter 0 are 34, 16, 16 and 4, because the four outputs cover 27, 18, 18 and 12 pixels, and the other 28 sums are 0. With ``Shift1 = 1`` the activations are 17, 8, 8 and 2, then zeros. Let ``V[0][0]`` to ``V[0][3]`` be 1 with ``B2[0] = -3``, ``V[1][0] = -1`` and ``V[2][1] = 2``, and every other dense weight and bias 0. The dense sums are 32, -17, 16 and zeros. With ``Shift2 = 2`` and ``W = 3`` the latents are 7, 0 (since -17 shifts to -5) and 4, then zeros. The packet has count 4 and three words. Field 0 is ``0x1C40``, so bits 9:0 of word 0 are ``0x388`` and every later bit of the packet is zero. At unity gains the module sum is 96 with the code ``0x24``, so word 0 of crossing 0 without an error is ``0x00241388``.

Concurrent requests
-------------------

Where two requests meet on one register or resource, the outcome is fixed as below. Cases that a section above already settles point to it.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Two fast commands
     - Only one command is sent per crossing. Commands in consecutive crossings act in consecutive crossings, in the order sent, and none cancels another.
   * - Link reset and snapshot in consecutive crossings, in either order
     - The snapshot copies the raw words of the crossing that carried it, which a link reset does not touch.
   * - Counter reset in crossing ``y`` and snapshot in crossing ``y + 1``
     - ``SnapXid`` and ``SnapBunch`` are 1. With the snapshot in ``y`` and the counter reset in ``y + 1`` they hold the values of crossing ``y + 1``, before the reset acts.
   * - Orbit reset in the crossing in which the bunch number wraps
     - The orbit number is 0.
   * - Counter reset in the crossing in which the bunch number would wrap
     - See `Fast commands`_.
   * - Counter reset with crossings in flight
     - See `Packet crossing id`_.
   * - Two counter resets less than ``D + 2`` crossings apart
     - See `Packet crossing id`_ and `Repeater`_.
   * - Counter reset and a link reset that changes ``D`` in one of the ``D`` crossings after it
     - See `Packet crossing id`_.
   * - Counter reset while a lane is locked or searching
     - See `Link reset`_.
   * - Write of ``RefLatency`` and a link reset
     - See `When a write applies`_.
   * - Write of a staged register and a buffer reset
     - See `When a write applies`_.
   * - Buffer reset while a packet is on the output
     - See `Buffer reset`_.
   * - Buffer reset and the rows around it
     - The row before row ``B`` is sent as usual. From row ``B`` on no packet starts until the switch.
   * - Buffer reset while another is under way
     - See `Buffer reset`_.
   * - Status row and a packet on the output
     - See `Output rows`_.
   * - Packets of one crossing competing for the buffer
     - See `Decision rule`_.
   * - Buffer write and row sample in the same cycle
     - See `Output rows`_.
   * - Drain of a row and a decision
     - See `Decision timing`_.
   * - Gain, threshold or mask write while the data path reads it
     - Every cell of a crossing sees either the old or the new value, by the rules of `When a write applies`_. A threshold write applies one crossing earlier than a gain write committed in the same cycle.
   * - Two gain or threshold commits
     - They must be at least two cycles apart. An I2C byte takes far longer, so they never meet.
   * - Autoencoder weight or bias write while the engine reads it
     - Each layer of a crossing sees either the old or the new value, by the rules of `When a write applies`_. The convolution of a crossing may see the new value while its dense layer sees the old one.
   * - ``AeSelect`` set together with a ``Mode`` value for one module
     - The module is in the autoencoder mode. ``Mode`` applies again from the first crossing after ``AeSelect`` is cleared.
   * - Writes to the bytes of two multi-byte registers interleaved
     - The shadow is shared, so a commit takes whatever the shadow holds. The order is the software's duty.
   * - Reads of two ``RL`` registers interleaved
     - The higher bytes return the value latched by the latest read of a byte 0.
   * - Counter, live value or snapshot changing between the byte reads of one value
     - The bytes belong to the value latched with byte 0.
   * - Event and clearing write of a sticky status bit in the same cycle
     - The event wins, and the bit stays set.
   * - Upset in one copy of a triplicated register and a write to it in the same cycle
     - The write wins in all three copies.
   * - Upsets in two registers in the same cycle
     - See `Counters and status`_.
   * - Mode, ``BcCount`` or ``RptPeriod`` write while crossings are in flight
     - Each crossing is packed with the values captured at its aligned cycle (see `When a write applies`_), so a crossing never mixes two modes or two counts, and the receiver frames every packet by its count.
   * - Counter reset while a module is in repeater mode
     - See `Repeater`_.
   * - ``RptPeriod`` lowered below the running count
     - The next crossing has count 0 and sends, because its ``c + 1`` is at least the new ``k``.
   * - Injection acting and a write of ``EccInject`` committed in the same cycle
     - See `Injection`_.
   * - Injection armed during a buffer reset, or with module 0 disabled
     - See `Injection`_.
   * - A double error in the count of a packet on the output and a buffer reset
     - See `Buffer reset`_. The finished packet ends by the voted start bits.
   * - Uncorrectable word and a clearing write of ``Status`` bit 5 in the same cycle
     - The event wins, as for every sticky bit.
   * - I2C access in the crossing in which a soft reset acts
     - The access is handled normally, and the register file is not reset.

