Build and test flow
===================

Every check runs from the ``Makefile`` at the top of the repository, and the
continuous integration script ``.ci/run`` calls the same targets. The tools
are Verilator, slang, Yosys with its built-in ``read_slang`` front end,
SymbiYosys with Yices and Bitwuzla, eqy and Verible, together with the
Python packages pinned in ``dv/requirements.txt``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator ``--lint-only -Wall`` and slang (warnings as errors) on
       ``syn/tcl_common_lint.sv``, which holds every common block in its
       corner configurations, and on ``syn/tcl_rc_syn.sv`` for each build
       below. slang alone also reads the layout top of every unit
       (``syn/units``, see the timing chapter)
   * - ``make elab``
     - Yosys reads the same designs through ``read_slang`` and runs
       ``syn/elab.tcl``, which fails on a latch, a combinational loop, or an
       undriven or multiply driven net
   * - ``make test``
     - ``pytest`` over ``dv/`` with ``JOBS`` workers (the core count, at most
       eight), leaving out tests marked ``regress``, with line, branch and cover
       point data written as it runs. ``TESTS=dv/common`` narrows the run.
   * - ``make coverage``
     - merges the data of ``make test`` and fails below the limits of the
       verification chapter, section Coverage
   * - ``make formal``
     - the SymbiYosys proofs, through ``dv/formal/formal.mk``
   * - ``make mutants``
     - every row of the mutant table, each on a copy of the tree against its
       named test
   * - ``make regress``
     - every test, the ``regress`` set included, on seeds 1, 7 and 11. Outside
       CI.
   * - ``make targets``
     - the measured targets, one ``make target-*`` each, printing a ``TARGET``
       line with the figure and its limit. Outside CI.
   * - ``make model``
     - the Murphi models, through ``dv/murphi/model.mk``. Outside CI.
   * - ``make synth``
     - the OpenROAD flow's synthesis of one build on ASAP7 and its setup timing at the slow
       corner (see Synthesis below and the timing chapter). Outside CI.
   * - ``make synth-size``
     - cells, flops and macros of every instance after Yosys's generic synthesis. Outside CI.
   * - ``make gate``
     - the top-level ``smoke`` test on the synthesized netlist of the min build, in Icarus
       Verilog. Outside CI.
   * - ``make pnr``
     - placement and routing unit by unit through the OpenROAD flow
       (``syn/orfs/pnr.mk``, see the timing chapter). Outside CI.
   * - ``make format``
     - ``verible-verilog-format --inplace`` on every SystemVerilog file

``make -j`` runs the lint and elab steps of the builds in parallel. CI runs
``make lint elab test coverage formal mutants``, and given together on one
command line these targets run in that order even under ``make -j``.

Builds
------

``syn/tcl_rc_syn.sv`` wraps ``tcl_rc_top`` with plain integer parameters and
builds the configuration struct with ``tcl_pkg::tcl_cfg_make``.

.. list-table::
   :header-rows: 1

   * - Build
     - PORTS
     - DATA_BITS
     - TAGS
     - BUFFER_KIB
     - AXI_ID_BITS
   * - default
     - 4
     - 512
     - 256
     - 64
     - 8
   * - min
     - 1
     - 256
     - 32
     - 8
     - 4
   * - max
     - 8
     - 512
     - 1024
     - 256
     - 12

Synthesis
---------

``make synth`` runs the OpenROAD flow scripts in ``$FLOW_HOME`` on ``syn/tcl_rc_syn.sv`` with
the configuration in ``syn/orfs/config.mk`` and works in ``build/orfs``. With no arguments it
synthesizes the default build. A build is picked with ``TCL_PORTS``, ``TCL_DATA_BITS``,
``TCL_TAGS``, ``TCL_BUFFER_KIB`` and ``TCL_AXI_ID_BITS``, for example::

    make synth TCL_PORTS=1 TCL_DATA_BITS=256 TCL_TAGS=32 TCL_BUFFER_KIB=8 TCL_AXI_ID_BITS=4

``ORFS_CORES`` sets the flow's ``NUM_CORES`` and defaults to the machine's core count, at most
eight. ``ORFS_BUILD`` moves the flow's work folder. The target prints the cell count, the macro
count, the worst setup slack and the TNS at the slow corner, the slack of the paths that the
timing chapter follows by name, and the run times of the two Yosys steps. It fails when the
flow fails, and when the cell, macro or slack line is missing from the report or does not
parse.

The flow keeps the hierarchy in synthesis. ``syn/orfs/canonicalize.tcl`` runs in the flow's
first Yosys step. slang gives every instance a module of its own, so the script points every
root port at the module of port 0 once it has compared their bodies (generated names aside),
and it marks the units in ``TCL_KEEP_UNITS`` to be kept whole. ABC then maps one port, not
four, and never the whole design at once.

``make synth-size`` reads the same sources into Yosys, shares the ports the same way and runs
Yosys's generic synthesis without ABC (``synth -noabc``). It writes one line per instance to
``build/size/<variant>.txt`` with the cells, flops and macros of the instance and everything
below it, and then those of the instance alone. ``build/size/<variant>_macros.txt`` lists the
macro of every RAM tile with the path of its wrapper.

Gate-level check
----------------

``make gate`` runs the top-level ``smoke`` test (``dv/top/cocotb_smoke.py``) on the
synthesized netlist of the min build, which it makes with ``make synth`` when the netlist is
missing or older than a source. Icarus Verilog simulates the netlist (``1_2_yosys.v``, since
this flow version writes no ``1_synth.v``) with the platform's RVT cell models and our own macro models from ``rtl/asap7``. Every flop
and RAM starts at X. The bench top ``syn/gate/tcl_gate_top.sv`` has the ports of
``dv/tb/tcl_tb_top.sv`` with plain integer sizes, because Icarus cannot read members of the
configuration struct in constant expressions. It also copies each port's credit structs into
plain struct variables, because Icarus reads a member of an element of a packed struct array
as X. ``syn/gate/cocotb_gate.py`` runs the smoke test unchanged. Beside it, the same test checks at the first clock edge after reset ends, and
again once that edge has settled, that every valid and ready, ``link_disable_o``,
``apb_pready``, ``irq_valid_o`` and every field of ``fc_release_o`` are 0 or 1. The target
fails on any failure of the test, on a missing netlist or cell model, on a port whose width
differs from the netlist's, and when no test ran. The timing chapter gives its last result and
run time.

Lint waivers
------------

Each waiver carries its reason where it is written. Verilator's
``SYNCASYNCNET`` is waived on the command line, because ``rst_ni`` appears in
the ``disable iff`` clause of every concurrent assertion and Verilator counts
that as a synchronous use of an asynchronous reset. File-level waivers are in
``syn/lint_waivers.vlt``.

Structural checks
-----------------

``syn/elab.tcl`` reads the design with its hierarchy kept, runs ``proc`` and
fails on any ``$dlatch``, ``$adlatch`` or ``$dlatchsr`` cell. slang gives a
variable (or the bits of one) that nothing assigns its initial value, so
such a signal shows up as a buffer from an unknown constant rather than as
an undriven wire, and the script fails on every such buffer. It then runs
``check -assert`` on each module, which finds undriven nets, nets with two
drivers and loops inside a module, and finally ``scc`` on the flattened
design for loops that run through several modules. The SRAM and register
file macros are black boxes.

``check`` slows down with the square of a cell's width, and the 1024-tag
tables of the max build would take it many minutes, so wide multiplexers are
split into narrow cells before it. Ports 1 to 7 are instances of exactly the
same module as port 0 (``ELAB_CHECK_SKIP`` in the ``Makefile``), so they go
through the latch and undriven checks but not through ``check`` and the loop
search, where they are black boxes.

We tried the script by planting faults in ``tcl_skid`` in a scratch copy and
running it on ``syn/tcl_common_lint.sv``: a latch, a loop through two
assignments, a loop through a submodule, a second driver of a net, an
undriven ``wire``, an undriven ``logic`` and one undriven bit of a vector
each made it fail, and the unchanged copy passed.

Tests
-----

Tests are Python files named ``test_*.py`` under ``dv/``, and their names
must be unique across ``dv/`` because pytest imports them by base name. A
test builds its Verilog top with Verilator and runs cocotb tests through
``dv/tcl_runner.py``:

.. code-block:: python

   import tcl_runner

   def test_tcl_fifo(config):
       tcl_runner.run(
           __file__,
           toplevel="tb_tcl_fifo",
           name=f"fifo_{config}",
           file_lists=["rtl/tcl_common.f", "rtl/tcl_asap7_models.f"],
           sources=[Path(__file__).parent / "tb_tcl_fifo.sv"],
           parameters=CONFIGS[config],
       )

The cocotb tests live in the same file, with names that do not start with
``test_`` so that pytest leaves them to cocotb. ``run`` builds in
``build/<folder below dv>/<name>``, compiles with assertions on and random
initial values (``--x-assign unique``, ``--x-initial unique`` and
``+verilator+rand+reset+2``), runs on a fixed seed, and fails unless the
results list at least one test and no failure. Logs are ``build.log`` and
``sim.log`` in the build folder. A new suite is a new folder under ``dv/``
with its tests in it, and nothing else needs to be registered.

Verilator can show a clock edge at time zero, from the random start values
of the top-level inputs, before the testbench has driven reset. Testbench
tops therefore instantiate ``tcl_tb_assert_gate`` (``dv/common``), which keeps
concurrent assertions off until just after the first clock edge in reset
that comes after time zero. Edges at time zero do not count, because
Verilator gives each module's copy of a port its own random start value, so
one process can see such an edge while another does not. A reset that is low
from time zero has no fall, so the asynchronously reset flops keep their
random start value up to that first clock edge, and the checks of the edge
itself would still sample it. A bench that releases reset before any clock
edge in reset stops with an error, because its assertions would never be on.

Runs longer than CI can afford are marked ``@pytest.mark.regress``, which
``make test`` leaves out and ``make regress`` runs. A test that fails and stays
in the suite is marked ``xfail`` with ``strict=False`` and a reason.
