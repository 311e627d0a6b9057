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

6 Mutants
=========
