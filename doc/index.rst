Azmidi-D2D
==========

Azmidi-D2D is a channelized die-to-die link adapter. One instance sits on
each die, and two instances exchange 64 packet channels, a 512-bit AXI4
memory tunnel and 64-bit doorbell messages over 16 lanes of 64b/67b-framed
words at 360 MHz, 368.64 Gb/s raw. The link keeps one stream of 16-word beats
in each direction, protected by a CRC24 on every control word and a CRC32 per
lane and metaframe, with go-back-N replay from a 256-beat buffer and a
degrade to an 8-lane map when a lane fails. Flow control is a per-channel
XON/XOFF calendar carried in the control words. A second build, C2C, drives
an external device over 8 lanes with out-of-band flow control and no replay,
and marks every damaged packet with an error flag instead.

.. toctree::
   :maxdepth: 2

   interface
   link_format
   flow_control
   operation
   retry
   microarchitecture
   pipeline
   design_review
   verification
