==========================
Chertsey-DEMOD Datasheet
==========================

Chertsey-DEMOD is a DVB-T-class COFDM demodulator channel. The documents
below make up its specification and its records.

* `interface <interface.rst>`_
* `architecture <architecture.rst>`_
* `units/fe <units/fe.rst>`_
* `units/acq <units/acq.rst>`_
* `units/fft <units/fft.rst>`_
* `units/trk <units/trk.rst>`_
* `units/chest <units/chest.rst>`_
* `units/eqm <units/eqm.rst>`_
* `units/tps <units/tps.rst>`_
* `units/sdm <units/sdm.rst>`_
* `units/vit <units/vit.rst>`_
* `units/outer <units/outer.rst>`_
* `units/ctrl <units/ctrl.rst>`_
* `units/cordic <units/cordic.rst>`_
* `units/recip <units/recip.rst>`_
* `design_review <design_review.rst>`_
* `verification <verification.rst>`_
* `testbench <testbench.rst>`_
* `formal <formal.rst>`_
* `coverage <coverage.rst>`_
* `implementation <implementation.rst>`_
* `known_issues <known_issues.rst>`_
