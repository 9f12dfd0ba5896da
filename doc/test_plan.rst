Test plan
=========

Desenzano-TLB is tested at two levels. Each unit that carries a hard protocol has a testbench of its
own in ``dv/unit/``, and the whole block is tested by ``dv/tb/tb_top.sv`` with core BFMs, an AXI
memory BFM, a PTE-editing agent and an APB BFM. Every response is checked by the scoreboard against
the reference model, and bound checkers carry the concurrent assertions of every unit. You run a test
with ``make test FILTER=name``.

Corner cases
------------

Each corner case of the requirements has a directed top-level test.

Protocol model counterexamples
------------------------------

Each counterexample found by the protocol models is retold as a directed top-level test.

Random regression
-----------------

Measurements
------------

Cover points
------------

Formal properties
-----------------
