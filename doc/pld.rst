Payload
=======

The payload unit turns the pulse bursts that follow the STS into soft bits, decodes them with a K = 7 Viterbi decoder, checks the length octet and the CRC, and keeps the decoded octets for the report packet. The frame format specification defines the payload as sent.

Soft bits
---------

Viterbi decoder
---------------

The decoder ``trn_pld_vit`` takes one pair of soft values per trellis step and runs 64 add-compare-select (ACS) units, one step per cycle. Path metrics are 10-bit modulo values and are never normalised. The 64 decisions of every step go to a 128 x 64 register file, one word per step. The decoder releases the input bits in blocks of 16 steps by a traceback that starts 63 steps after the first step of the block, from the state with the smallest path metric. The bits after the last such block come from a final traceback that starts in state zero at the end step, because the tail terminates the code there.

Ports
~~~~~

Every port is synchronous to ``clk``, and ``rst_n`` is the active-low asynchronous reset. A pulse is high for one cycle.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``vit_start``
     - in
     - 1
     - Pulse. Clears the decoder and starts the decode of an attempt. It wins over ``vit_stop`` in the same cycle.
   * - ``vit_stop``
     - in
     - 1
     - Pulse. Ends the decode. From the next cycle on the decoder releases no bit and ignores every input until the next ``vit_start``.
   * - ``vit_soft_valid``
     - in
     - 1
     - Pulse. One soft pair, that is one trellis step. The first pair after ``vit_start`` is step 0.
   * - ``vit_soft_a``, ``vit_soft_b``
     - in
     - 4 each
     - Soft values of the coded bits ``a[t]`` and ``b[t]`` of the step, two's complement from -8 to +7. A positive value means coded bit 0, that is a +1 pulse.
   * - ``vit_end_valid``
     - in
     - 1
     - Pulse. The end step is known. Only the first pulse of an attempt is taken.
   * - ``vit_end_step``
     - in
     - 11
     - The end step ``E``, the index of the last trellis step of the payload, ``8*(N + 3) + 5`` for length octet ``N``. It is read with ``vit_end_valid``.
   * - ``vit_bit_valid``
     - out
     - 1
     - Pulse. A decoded bit.
   * - ``vit_bit``
     - out
     - 1
     - The decoded input bit ``u[t]``. Bits leave in order from ``u[0]``, the most significant bit of the length octet.
   * - ``vit_bit_last``
     - out
     - 1
     - High with the last bit, ``u[E - 6]``. The six tail bits are not released.

You start a decode with ``vit_start``, hand over one soft pair per step and give the end step once the length octet is known. The decoder is active from the cycle after ``vit_start`` until its last bit has left or ``vit_stop``. Soft pairs and the end step outside that time are ignored, and so are those in the cycle of ``vit_start`` or ``vit_stop``.

Trellis
~~~~~~~

The encoder of the frame format specification is described by its state, the last six input bits. Before step ``t`` the state is ``s = u[t-1]*32 + u[t-2]*16 + ... + u[t-6]``, so the newest bit is bit 5. Step ``t`` moves state ``s`` with input ``u = u[t]`` to state ``n = u*32 + (s >> 1)``. Each state ``n`` therefore has two predecessors, ``2*(n mod 32) + x`` with ``x`` in {0, 1}, and ``x`` is the bit that leaves the register. The seven-bit word ``r = 2*n + x`` holds ``u[t]`` in bit 6 and ``u[t-6]`` in bit 0, and the branch from predecessor ``x`` into ``n`` carries

.. code-block:: text

    a(n, x) = parity(r & 0o133)
    b(n, x) = parity(r & 0o171)

Both generators have bit 0 set, so the branch with ``x = 1`` carries the complements of the coded bits of the branch with ``x = 0``. The encoder starts in state 0, and the six zero tail bits bring it back to state 0 at step ``E``.

Branch metrics
~~~~~~~~~~~~~~

With the soft values ``ya = vit_soft_a`` and ``yb = vit_soft_b`` of step ``t``, the cost of a coded bit ``c`` is

.. code-block:: text

    cost(y, 0) = 7 - y
    cost(y, 1) = y + 8

which lies in 0 to 15. The branch metric of a branch with coded bits ``(a, b)`` is ``cost(ya, a) + cost(yb, b)``, from 0 to 30. A smaller metric is a better match. Note that a soft value of 0 costs 7 for a coded 0 and 8 for a coded 1.

Path metrics
~~~~~~~~~~~~

Each state has a 10-bit path metric ``M(n)``, kept modulo 1024. At ``vit_start`` state 0 gets 0 and every other state gets 256. Over the first six steps a path from another state therefore costs at least 256, more than any path from state 0 can cost (6 x 30 = 180), so every survivor descends from state 0 as if the other states were forbidden.

Two modulo values ``p`` and ``q`` are compared by the sign of their difference:

.. code-block:: text

    less(p, q) = bit 9 of ((p - q) mod 1024)

This is exact when the true values differ by less than 512. From step 6 on, every state can be reached from the best state of six steps earlier, so the spread of the 64 true metrics is at most 180. Before that, it is at most 256 + 5 x 30 = 406. The two candidates of an ACS differ by at most the spread plus one branch metric, 436, and the best-state search compares metrics whose spread is at most 406. Both stay below 512, so every comparison is exact, and you can model the metrics with unbounded integers and get the same decisions.

Add-compare-select
~~~~~~~~~~~~~~~~~~

For each state ``n`` at step ``t`` the candidates are

.. code-block:: text

    c0 = (M(2*(n mod 32))     + bm(a(n, 0), b(n, 0))) mod 1024
    c1 = (M(2*(n mod 32) + 1) + bm(a(n, 1), b(n, 1))) mod 1024

The decision is ``d[t](n) = less(c1, c0)``, so a tie takes ``x = 0``, and the new metric is ``c1`` when ``d[t](n)`` is set and ``c0`` otherwise. All 64 states are updated together from the metrics of step ``t - 1``.

Survivor memory
~~~~~~~~~~~~~~~

The decisions of step ``t`` are written as one 64-bit word to address ``t mod 128`` of the register file (``trn_rf_128x64``), with ``d[t](n)`` in bit ``n``. The file thus holds the decisions of the last 128 steps. The word of a step is written at the end of the third cycle after its soft pair is on the ports, and a read can return it from the next cycle on.

Traceback
~~~~~~~~~

A traceback from state ``m`` at step ``S`` follows the survivors back:

.. code-block:: text

    state(S) = m
    state(t - 1) = 2*(state(t) mod 32) + d[t](state(t))     for t = S down to F + 1
    u[t] = bit 5 of state(t)                                 for t = L down to F

It reads the words of steps ``S`` down to ``F + 1``, one per cycle, and gathers the bits ``u[F]`` to ``u[L]`` in reverse order. Bits of steps above ``L`` are passed over. A single traceback engine serves every traceback, one at a time.

Regular blocks
~~~~~~~~~~~~~~

Block ``j`` holds steps ``16*j`` to ``16*j + 15`` and has the traceback step ``T_j = 16*j + 63``. When step ``T_j`` has been computed, a tree of modulo comparators finds the state with the smallest path metric after that step. The tree compares pairs with ``less`` and keeps the lower-numbered state when the two metrics are equal, so it returns the lowest-numbered state among those with the smallest metric. It has six levels in three pipeline stages. The block is decoded by a traceback with

.. code-block:: text

    S = T_j,  m = best state after step T_j,  F = 16*j,  L = 16*j + 15

so the newest bit of a block is decided 48 steps behind the start of its traceback and the oldest 63 steps behind it. Block 0 is always decoded this way, at step 63. Block ``j`` from 1 on is decoded this way when ``T_j <= E``.

End of the payload
~~~~~~~~~~~~~~~~~~

With ``J`` regular blocks, the bits from ``u[16*J]`` to ``u[E - 6]`` come from the final traceback, which the tail allows to start in state 0:

.. code-block:: text

    S = E,  m = 0,  F = 16*J,  L = E - 6
    J = 1                              when E < 79
    J = (E - 63) div 16 + 1            otherwise

The final traceback starts once step ``max(E, 63)`` has been computed, the regular traceback of block ``J - 1`` has released its bits and the end step is known. For ``E`` from 79 on it reads 53 or 61 words and releases 48 or 56 bits. For the shortest payloads (``N`` up to 4, ``E`` below 63) block 0 is decoded at step 63, through steps that lie after the payload, and the final traceback releases the remaining 8 to 40 bits.

The length octet leaves the decoder with block 0, so the end step is normally given after the decoder has taken steps beyond ``E``. This is expected. The decisions of those steps are never used, and the decoder ignores every soft pair after step ``max(E, 63)`` once it has the end step. The words the final traceback reads, steps ``16*J + 1`` to ``E``, are always among the last 128 written.

You must give the end step before the soft pair of step 79. The released bits then depend only on the soft pairs and ``E``. A later end step could let block 1 be decoded before the decoder knows that it lies past the end.

Timing
~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Soft pair spacing, smallest
     - 8 cycles (the fastest payload gives 10.7)
   * - ACS steps
     - one per cycle
   * - Soft pair of step ``T_j`` to the first bit of block ``j``
     - 72 cycles
   * - Soft pair of step 63 to the last bit of the length octet
     - 79 cycles
   * - Traceback engine busy per regular block
     - 80 cycles, of at least 128 between blocks
   * - End step, latest
     - before the soft pair of step 79
   * - Final traceback, start to last bit
     - at most 119 cycles
   * - ``vit_stop`` to idle
     - 1 cycle

A block traceback starts 6 cycles after the soft pair of its step ``T_j``. Every traceback releases its bits in consecutive cycles.

Checks
~~~~~~

The bound checker of the decoder asserts the soft pair spacing and the latest end step, that every survivor word is written to the address of its step and in step order, that every read addresses a step among the last 128 written and never the word written in the same cycle, that the traceback engine is idle whenever a block asks for it, and that the reads of a traceback step down by one per cycle.

Length, CRC and buffer
----------------------
