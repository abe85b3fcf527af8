Payload
=======

The payload unit turns the pulse bursts that follow the STS into soft bits, decodes them with a K = 7 Viterbi decoder, checks the length octet and the CRC, and keeps the decoded octets for the report packet. The frame format specification defines the payload as sent.

Soft bits
---------

Viterbi decoder
---------------

Length, CRC and buffer
----------------------
