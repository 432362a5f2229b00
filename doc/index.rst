=========
Tincal-RC
=========

Tincal-RC is a PCIe root complex transaction layer with up to eight root ports, 512-bit paths
and a shared linked-list completion reassembly buffer per port. Its documents are:

* `Interface <interface.html>`_, what is seen at the ports and registers, with the register map
* `Architecture <architecture.html>`_, units, pipelines, RAMs and budgets
* `Common blocks <common_blocks.html>`_, the FIFOs, RAM wrappers and arbiters every unit uses
* `Models <models.html>`_, the Murphi models of the read protocol and the reassembly pipeline
* `Design review <design_review.html>`_, the faults found in the plan and their fixes
* `Verification <verification.html>`_, the test plan, targets, coverage and known issues
* `Timing <timing.html>`_, synthesis and setup slack on ASAP7
* `Build <build.html>`_, the make targets and how a test folder is added

Labels such as DR-21 in these documents name rows of the design review table.

Each page is built from the reStructuredText file of the same name in ``doc/``, for example
with ``python3 -m docutils doc/interface.rst interface.html``.
