Frame format
============

A frame is a sequence of pulses on a grid of chips at 499.2 MHz. The receiver samples it at two samples per chip (998.4 MS/s), so chip ``m`` of the frame starts at sample ``2m`` after the frame start. A pulse carries a polarity of +1 or -1, and an empty chip carries no pulse. The pulse shape is not part of the format. The testbench frame generator uses a raised-cosine pulse of 499.2 MHz bandwidth and roll-off 0.5, centred on its chip.

The frame consists of these parts, sent in this order:

.. list-table::
   :header-rows: 1

   * - Part
     - Length
     - Content
   * - Preamble
     - any number of symbols
     - Repetitions of the preamble symbol
   * - SFD
     - 8 or 16 symbols
     - The preamble symbol multiplied by the SFD pattern
   * - Gap
     - 512 chips
     - Empty
   * - STS
     - 1,024 to 4,096 pulses in steps of 128
     - Scrambled timestamp sequence, one pulse every 8 chips
   * - Gap
     - 512 chips
     - Empty, present only before a payload
   * - Payload
     - optional
     - Coded payload bits, each a burst of pulses

Preamble symbol
---------------

The preamble symbol is built from a ternary code ``c[0] .. c[L-1]`` with ``c[j]`` in {-1, 0, +1} and a code length ``L`` from 16 to 127. Each code chip is followed by ``S - 1`` empty chips, with a spreading factor ``S`` of 4 or 16. Code chip ``j`` is therefore sent at chip ``j*S`` of the symbol, and the symbol is ``L*S`` chips long. The symbol length in samples is ``P = 2*L*S``. The product ``L*S`` must not exceed 512, so ``P`` is at most 1,024. ``P`` is always a multiple of 8.

Code chip 0 is sent first. The code is programmed in the ``CODE0`` to ``CODE7`` registers (see the interface specification).

Start-of-frame delimiter
------------------------

The SFD contains ``N_sfd`` symbols, 8 or 16. SFD symbol ``i`` is the preamble symbol multiplied by the pattern value ``s[i]`` in {-1, 0, +1}, so a 0 value is an empty symbol. Pattern value 0 is sent first. The SFD follows the last preamble symbol with no gap, and its symbols keep the preamble symbol period. The pattern is programmed in ``SFD_PATTERN``. A usable pattern has at least one value that is not +1 in each of its last two positions, because the receiver decides the end of the SFD by correlation and checks that the symbol after it is not preamble.

Scrambled timestamp sequence
----------------------------

The STS starts 512 empty chips after the end of the last SFD symbol. It contains ``K = 128*B`` pulses with ``B`` from 8 to 32, and pulse ``k`` is sent at chip ``8*k`` of the STS. Chip 0 of the STS is the ranging marker (below).

The pulse polarities come from AES-128 in counter mode. The 128-bit key ``KEY`` and the 128-bit initial counter ``V`` are both taken as 16-byte strings, byte 0 first. Block ``b`` (0 to ``B - 1``) is the AES-128 encryption under ``KEY`` of the 16-byte big-endian representation of ``(V + b) mod 2^128``. Pulse ``k = 128*b + i`` takes bit ``i`` of block ``b``, where bit ``i`` is bit ``7 - (i mod 8)`` of byte ``i / 8`` (the most significant bit of byte 0 is bit 0). A bit value of 1 sends a +1 pulse and a bit value of 0 sends a -1 pulse.

Payload
-------

The payload is present only when it is enabled in ``FRAME``. It starts 512 empty chips after the last STS chip slot, that is at chip ``8*K + 512`` of the STS.

The payload octets are a length octet ``N`` (0 to 127), the ``N`` data octets, and a 16-bit CRC, high octet first. The CRC is CRC-16-CCITT with polynomial ``x^16 + x^12 + x^5 + 1`` (0x1021), initial value 0xFFFF, no bit reflection and no final inversion, computed over the length octet and the data octets. Octets are sent most significant bit first. Six zero tail bits follow the CRC, so the encoder sees ``8*(N + 3) + 6`` input bits.

The input bits are coded with the rate 1/2, constraint length 7 convolutional code with generators 133 and 171 (octal). The encoder starts in the all-zero state. For input bit ``u[t]``, the two coded bits are ``a[t] = parity(u[t..t-6] & 133)`` and ``b[t] = parity(u[t..t-6] & 171)``, where the most significant generator bit multiplies ``u[t]``. They are sent ``a[t]`` first.

Every coded bit is a burst of ``Nb`` pulses of equal polarity, with ``Nb`` programmed as 1, 2, 4, 8 or 16. A coded bit of 0 is sent as +1 pulses and a coded bit of 1 as -1 pulses. Pulse ``k`` of coded bit ``i`` is sent at chip ``8*(i*Nb + k)`` of the payload.

A receiver that finds a length octet above 127 stops decoding and reports the length error.

Ranging marker and timestamps
-----------------------------

The ranging marker is the centre of the first-path pulse of STS chip 0, as seen at the ADC. Every timestamp the block reports is a time base value of this marker, in units of 1/64 sample (15.65 ps). The preamble timestamp derives the marker from the preamble CIR and the known distance from the last SFD symbol to the STS. The STS timestamp derives it from the STS CIR. The first-path specification gives the exact arithmetic.
