Test plan
=========

Every feature of the block is checked by at least one test at the top level, and the hardest units
also have benches of their own. Expected values come from the model package (``dv/bk_model``) or
from a reference written in the test. The tables below name each test by bench and test function,
so ``make test BENCH=<bench> TESTCASE=<test>`` runs it.

Unit benches
------------

Top level: acquisition, handoff and recovery
--------------------------------------------

Top level: tracking, slips and navigation symbols
-------------------------------------------------

Top level: events, interrupts, corner cases and run-time modes
--------------------------------------------------------------

Top level: ingress
------------------

Cover points
------------

Proofs
------
