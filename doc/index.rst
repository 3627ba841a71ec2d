Haramosh-OFDMRX
===============

Haramosh-OFDMRX is a four-antenna OFDM burst receiver baseband. It sits
between the ADC sample streams and an FEC decoder, acquires the carrier
offset from an inverse-repeat training block, estimates the channel,
combines the antennas by maximal ratio and delivers 6-bit LLRs for BPSK to
256-QAM, all on one 96 MHz clock.

.. toctree::
   :maxdepth: 1

   interface
   spec/air_interface
   spec/data_movement
   spec/common
   spec/ingress
   spec/detect
   spec/acq
   spec/fine
   spec/nco
   spec/fft
   spec/chest
   spec/eq
   spec/track
   spec/demap
   spec/ctrl
   spec/replay
   design_review
   testplan
   formal
