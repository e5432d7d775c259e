Fukui-NBLDPC decoder
====================

``fk_nbldpc`` is a row-parallel layered decoder for non-binary LDPC codes over
GF(32) and GF(64), built for IHP SG13G2 at 96 MHz.

* `Decoding algorithm <algorithm.rst>`_ defines the arithmetic bit for bit.
* `Interface <interface.rst>`_ gives the ports, streams, registers and latency.
* `Microarchitecture <microarchitecture.rst>`_ describes the units, the layer
  pipeline, hazards and memories.
* `Design review <design_review.rst>`_ lists the faults found in the design
  before RTL, their fixes and the tests that cover them.
* `Verification <verification.rst>`_ gives the decoder's testbenches and
  tests, the coverage figures with their exclusions, the cover points, the
  formal proofs, the mutants and the checks of the netlists.

The burst demodulator ``fk_demod`` delivers the gf64 decoder's symbol metrics
from complex baseband samples.

* `Burst demodulator algorithm <demod_algorithm.rst>`_ fixes the waveform and
  the fixed-point arithmetic.
* `Burst demodulator interface <demod_interface.rst>`_ gives the ports,
  registers, burst sequence, errors, latency and reset.
* `Burst demodulator microarchitecture <demod_microarchitecture.rst>`_
  describes the units, their schedule, memories and budget.

The tools and the steps they run are listed in the tools chapter of the
repository (`Tools <../tools/README.rst>`_).
