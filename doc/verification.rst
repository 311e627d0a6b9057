==========================================
Lashio-LDPC Verification
==========================================

1 Testbench
===========

The block is verified by module-based SystemVerilog testbenches with
bus-functional models, against one transaction-level reference model in
dv/model. Unit tests sit beside each unit in dv, and the top-level tests in
dv/top, dv/topcfg and dv/topfair drive every port of lsh_top.

2 Coverage
==========

3 Formal proofs
===============

4 Control upsets
================

5 Decoding accuracy
===================

The engine must decode at least 88% of 2,000 codewords at the raw bit error
rate at which a floating-point decoder succeeds on 90%. A decode succeeds when
it converges to the transmitted codeword. make accuracy measures this on the
floating-point model, the bit-exact model and the engine RTL, all on the same
codewords.

5.1 Channel and decoders
------------------------

Each codeword carries random information bits and is sent over a binary-input
Gaussian channel. Seven reads at 0, +-0.3 sigma, +-0.6 sigma and +-0.9 sigma
place every bit in one of eight bins, as a 3-bit soft read does. The three
decoders are set up as listed below.

================= ===============================================================
Decoder           Setup
================= ===============================================================
floating point    exact LLR of each bin, layered min-sum, normalization 13/16,
                  cap 8 iterations
bit-exact model   the same LLRs scaled so that the strongest bin reads +-15 and
                  rounded to 5 bits, k = 13 and offset 0 at every iteration,
                  cap 8
engine RTL        lsh_engine in the engine testbench under Verilator, with the
                  tables of the bit-exact model
================= ===============================================================

5.2 Procedure
-------------

The search and the measurement run in the steps below.

1. A bisection on 200 codewords a point finds the rate near the
   floating-point 90% point.
2. Three sets of 2,000 codewords at 0.98, 1.00 and 1.02 times that rate are
   decoded in floating point, and the 90% rate is interpolated between them.
3. A new set of 2,000 codewords at the interpolated rate is decoded by both
   models. It is written as engine test vectors in runs of 50 codewords, and
   the runs go through the engine testbench in up to four processes.

The testbench compares every result with the bit-exact model (convergence,
iteration count, unsatisfied count, bin histogram and the decoded data), so
a codeword counts as an RTL success only when the RTL agrees with the model
on it and the model's decision is the transmitted codeword. The run fails on
any disagreement, on a missing result and on an RTL success rate below 88%.

5.3 Results
-----------

The last run gave the figures below. It ran the command of make accuracy
with four processes on a shared machine whose load average was near 50, so
most of the wall time was spent waiting for a processor. The whole run used
60 min of processor time, about two thirds of it in the engine runs.

======================================= ==================
Quantity                                Value
======================================= ==================
raw bit error rate                      0.01780
codewords                               2,000
floating-point successes                1,784 (89.2%)
bit-exact model successes               1,792 (89.6%)
engine RTL successes                    1,792 (89.6%)
RTL equal to the model                  2,000 of 2,000
mean iterations (bit-exact model)       7.22
wall time, whole run                    91 min
engine runs, processor time             about 40 min
======================================= ==================

6 Mutants
=========
