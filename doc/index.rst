Scoria-TIADC
============

Scoria-TIADC is the background calibration and correction engine of a
16-way, 12-bit time-interleaved ADC that delivers 32 samples per cycle of a
400 MHz frame clock. It corrects the offset, gain, timing skew and per-code
static nonlinearity of every sub-ADC while traffic runs. Every estimate is
gated, every commit is atomic and checked, and a commit that makes the
residual spread worse is rolled back by the block itself.

.. toctree::
   :maxdepth: 2

   datapath
   calibration
   core
   estimators
   health
   interface
   verification
   design_review
