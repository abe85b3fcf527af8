Common cells
============

The units share a few small cells in ``rtl/common``: a reset synchronizer, a clock gate, two RAM wrappers, the SEC-DED encoder and decoder that protect the CIR RAM, and the slip tracker of the sequence unit and the payload unit. Every RAM, clock gate and synchronizer in the design sits behind one of these wrappers, so that the synthesis build can swap in the ASAP7 cells and macros while simulation uses plain models. The file list is ``rtl/common/trn_common.f``, and the widths and code tables are in ``rtl/common/trn_common.vh``.

The wrappers select their implementation with one macro. With ``TRN_ASAP7`` defined (the synthesis build, ``rtl/trn_rx_syn.f``) they instantiate the platform cells. Without it they contain behavioural models. The models hold a few simulation-only parts under ``ifndef SYNTHESIS``, so that Yosys and the lint runs see plain synthesizable code.

Reset synchronizer
------------------

``trn_rst_sync`` takes the asynchronous ``rst_n`` and gives a reset that asserts at once and releases on the second rising edge of ``clk`` after ``rst_n`` rises.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``rst_n_sync``
     - out
     - 1
     - Active-low reset, asserted asynchronously and released synchronously

Clock gate
----------

``trn_clk_gate`` gives ``clk_gated``, a copy of ``clk`` whose pulses are suppressed while ``enable`` is low. The enable is sampled by a latch that is transparent while ``clk`` is low, so ``enable`` may change anywhere in the cycle and takes effect from the next rising edge. In the synthesis build the wrapper is the ASAP7 integrated clock gate ``ICGx1_ASAP7_75t_R`` with its scan enable ``SE`` tied low. The behavioural model is the only latch that the elaboration check accepts.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``enable``
     - in
     - 1
     - Clock enable for the next cycle
   * - ``clk_gated``
     - out
     - 1
     - Gated clock

RAM wrappers
------------

``trn_ram_sp256x64`` is a single-port RAM of 256 words of 64 bits. A cycle with ``ce`` and ``we`` high writes ``wdata`` to ``addr``. A cycle with ``ce`` high and ``we`` low reads ``addr``, and the word appears on ``rdata`` in the next cycle. In the synthesis build it is the ``fakeram_256x64`` macro.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``ce``
     - in
     - 1
     - Access in this cycle
   * - ``we``
     - in
     - 1
     - Write when high, read when low
   * - ``addr``
     - in
     - 8
     - Word address
   * - ``wdata``
     - in
     - 64
     - Write data
   * - ``rdata``
     - out
     - 64
     - Read data, valid in the cycle after a read

``trn_rf_128x64`` is a register file of 128 words of 64 bits with one write port and one read port, both on ``clk``. A cycle with ``we`` high writes ``wdata`` to ``waddr``. A cycle with ``re`` high reads ``raddr``, and the word appears on ``rdata`` in the next cycle. A write and a read of different addresses may take place in the same cycle. A read of the address that is written in the same cycle returns undefined data, so you must bypass that case in the logic around the wrapper. In the synthesis build it is the ``fakeregfile_128x64`` macro, with both of its clocks on ``clk`` and its write mask tied to all ones.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock for both ports
   * - ``we``
     - in
     - 1
     - Write in this cycle
   * - ``waddr``
     - in
     - 7
     - Write address
   * - ``wdata``
     - in
     - 64
     - Write data
   * - ``re``
     - in
     - 1
     - Read in this cycle
   * - ``raddr``
     - in
     - 7
     - Read address
   * - ``rdata``
     - out
     - 64
     - Read data, valid in the cycle after a read

Read data is defined only in the cycle after a read. In every other cycle the models drive pseudo-random words on ``rdata``, so a design that holds on to stale read data fails in simulation as it would with the macros.

Simulation models
~~~~~~~~~~~~~~~~~

The design must never rely on RAM contents, so the models start from pseudo-random contents rather than zeros. The contents come from a 64-bit xorshift generator (shifts 13, 7 and 17) seeded with the plusarg ``+trn_ram_seed=N`` (1 when absent) mixed with a hash of the instance path. Every instance therefore starts differently, and the same seed and hierarchy give the same contents in Verilator and Icarus. Pass a different seed to rerun a test from other contents.

Both models have a backdoor task that XORs a mask into one stored word, which is how a testbench plants single-bit and double-bit errors:

.. code-block:: systemverilog

   // Flip bits 3 and 40 of word 17 in CIR bank 2
   @(negedge clk);
   dut.u_pac.u_ram.g_bank[2].u_bank.inject_flip(8'd17, 64'h0000_0100_0000_0008);

The task is ``inject_flip(addr, mask)``, with an 8-bit address for ``trn_ram_sp256x64`` and a 7-bit address for ``trn_rf_128x64``. It changes the word at once. Call it away from the rising edge (at the falling edge, for example), because a write to the same word at that edge would otherwise race with it. The specification of the unit that owns a RAM gives its instance path (``dut`` stands for the testbench's instance of ``trn_rx``).

SEC-DED code
------------

Each CIR RAM word holds 56 data bits ``d[55:0]`` protected by a single-error-correcting, double-error-detecting code: six Hamming check bits ``c[5:0]`` and one overall parity bit ``p``, 63 bits in all. A CIR word places its I part in ``d[27:0]`` and its Q part in ``d[55:28]``, both two's complement. The stored 64-bit word ``w`` is laid out as follows:

.. list-table::
   :header-rows: 1

   * - Bits of ``w``
     - Content
   * - ``[55:0]``
     - Data ``d[55:0]``
   * - ``[61:56]``
     - Check bits ``c[5:0]``
   * - ``[62]``
     - Overall parity ``p``
   * - ``[63]``
     - Written 0, ignored on read

Check bits
~~~~~~~~~~

Data bit ``d[j]`` has the Hamming position ``h(j)``, which is the ``j``-th integer (counting from 0) in the range 3 to 62 that is not a power of two. Positions 1, 2, 4, 8, 16 and 32 belong to the check bits ``c[0]`` to ``c[5]``.

.. list-table::
   :header-rows: 1

   * - Data bits
     - Positions ``h(j)``
   * - ``d[0]``
     - 3
   * - ``d[1]`` to ``d[3]``
     - 5 to 7
   * - ``d[4]`` to ``d[10]``
     - 9 to 15
   * - ``d[11]`` to ``d[25]``
     - 17 to 31
   * - ``d[26]`` to ``d[55]``
     - 33 to 62

Check bit ``c[k]`` is the XOR of every ``d[j]`` whose position ``h(j)`` has bit ``k`` set. Each check bit covers 30 data bits, given by these masks over ``d[55:0]``:

.. list-table::
   :header-rows: 1

   * - Check bit
     - Mask
   * - ``c[0]``
     - ``56'h55555556AAAD5B``
   * - ``c[1]``
     - ``56'h9999999B33366D``
   * - ``c[2]``
     - ``56'hE1E1E1E3C3C78E``
   * - ``c[3]``
     - ``56'hFE01FE03FC07F0``
   * - ``c[4]``
     - ``56'hFFFE0003FFF800``
   * - ``c[5]``
     - ``56'hFFFFFFFC000000``

The parity bit ``p`` is the XOR of all 56 data bits and all six check bits, so ``w[62:0]`` always has an even number of ones.

Decoding
~~~~~~~~

The decoder recomputes the check bits from the stored data. The syndrome ``s[5:0]`` has ``s[k]`` equal to ``w[56+k]`` XOR the XOR of ``w[55:0]`` under mask ``k``. The parity error ``e`` is the XOR of ``w[62:0]``. Bit 63 takes no part. The outcome follows from ``e`` and ``s``:

.. list-table::
   :header-rows: 1

   * - ``e``
     - ``s``
     - Meaning
     - ``data``
     - ``single_error``
     - ``double_error``
   * - 0
     - 0
     - No error
     - ``w[55:0]``
     - 0
     - 0
   * - 1
     - 0
     - Parity bit ``w[62]`` flipped
     - ``w[55:0]``
     - 1
     - 0
   * - 1
     - ``2^k``
     - Check bit ``c[k]`` flipped
     - ``w[55:0]``
     - 1
     - 0
   * - 1
     - ``h(j)``
     - Data bit ``d[j]`` flipped
     - ``w[55:0]`` with bit ``j`` inverted
     - 1
     - 0
   * - 1
     - 63
     - Odd number of errors, three or more
     - ``w[55:0]``
     - 0
     - 1
   * - 0
     - not 0
     - Two errors
     - ``w[55:0]``
     - 0
     - 1

Note that ``double_error`` stands for every uncorrectable word, and that the data of an uncorrectable word is passed on as stored. A word with three or more errors can also alias to a correctable syndrome, as with any SEC-DED code.

Encoder and decoder
~~~~~~~~~~~~~~~~~~~

``trn_secded_enc`` is combinational. It takes ``data`` (56 bits) and gives ``code`` (64 bits), the word ``w`` above.

``trn_secded_dec`` has one register stage. The outputs of a word presented with ``code_valid`` high appear in the next cycle with ``data_valid`` high. ``single_error`` and ``double_error`` are high only together with ``data_valid``, and ``data`` holds its value in cycles without ``code_valid``. All three flags are low in reset.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``code_valid``
     - in
     - 1
     - ``code`` holds a word to decode
   * - ``code``
     - in
     - 64
     - Stored word, usually the RAM read data
   * - ``data_valid``
     - out
     - 1
     - Outputs hold the decoded word
   * - ``data``
     - out
     - 56
     - Corrected data
   * - ``single_error``
     - out
     - 1
     - One bit was flipped and has been corrected
   * - ``double_error``
     - out
     - 1
     - The word is uncorrectable

The testbench in ``dv/unit/secded`` checks the encoder against an implementation built from the positions ``h(j)``, every single-bit error (bit 63 included) on 200 random words, and every pair of errors among the 63 code bits on 16 words. The testbench in ``dv/unit/ram`` checks the RAM models: random start, read latency, back-to-back reads, the register file ports and ``inject_flip``.

Slip tracker
------------

``trn_slip_track`` holds the part of the window reference that the sequence unit and the payload unit share (see Reference and Drift slips in :doc:`sts`). It registers the derotated lanes, their index and the slip event of the front end with the lane the slip falls on, keeps the last two slips seen while ``trk_wait`` is high, and captures ``pac_sfd_index`` when ``trk_capture`` is high. ``step_now`` is the slip of the registered cycle (+1 late, -1 early, 0 none), and ``record_step0`` and ``record_step1`` are the two kept slips, counted only when they lie at or after the captured index. Each unit drives ``trk_wait`` with its own state that waits for the SFD, and ``trk_capture`` with the first ``pac_sfd`` of the attempt in that state.
