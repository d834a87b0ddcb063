==========================
Chertsey-DEMOD Datasheet
==========================

Chertsey-DEMOD is a DVB-T-class COFDM demodulator channel. The documents
below make up its specification and its records.

.. toctree::
   :maxdepth: 1

   interface
   architecture
   units/fe
   units/acq
   units/fft
   units/trk
   units/chest
   units/eqm
   units/sdm
   units/vit
   units/outer
   units/ctrl
   units/cordic
   units/recip
   design_review
   verification
   testbench
   known_issues
