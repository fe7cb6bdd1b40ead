Test plan
=========

The top-level testbench (``dv/tb``) drives the four upstream ports, the APB
port and a memory model with a bit-error injector behind the downstream port.
A transaction-level reference model predicts every response, fault record and
command result, and a scoreboard compares them. Tests are chosen with
``+TEST=<name>`` on one Verilator build per configuration and run from random
initial state with assertions on. ``mk/dv.mk`` lists every test with its seed.

Targets
-------

Correction search
-----------------

Initializer and scrubber
------------------------
