==========================
Marbach-BBP Code Coverage
==========================

.. sectnum::

Measurement
===========

Line and branch coverage of the RTL is measured by the coverage simulator
with ``make coverage``. Every testbench of the test list is built with line
and user coverage counters, every listed test runs on its listed seeds, and
the data of the passing seeds are merged into one data file. The figures
count the files under ``rtl/`` only. Testbenches, bound checkers and macro
models are left out. The tool that runs the step is named in
``tools/README.rst``.

The simulator places one line point on each block of statements and one
branch point on each arm of an ``if`` and of a conditional operator. A line
counts as covered when a point on it was hit. Case items are counted as
lines. Expression and toggle coverage are not measured.

The rules of the measurement are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Rule
   * - Target
     - 90% of the RTL lines and 90% of the RTL branches, taken over all files
       of ``rtl/`` together
   * - Gate
     - Printed on every run and enforced only with ``COVERAGE_GATE=1``
   * - Failed seeds
     - Not counted. A failure that is not a known issue fails the target, as
       in ``make test``
   * - Missing data
     - A passing seed without a data file, a data file that cannot be read or
       a source edited during the run fails the target
   * - Exclusions
     - Listed with a reason in ``dv/coverage/exclusions``, each matched to
       exactly one source line by its text

The summary (``summary.txt``) and the uncovered line ranges and branches
(``holes.txt``) are written to ``build/coverage/``.

Results
=======

The figures below were measured by ``make coverage`` on the RTL and the test
list of commit ``6dccdbf``. The testbenches did not yet bind the checkers of
the formal properties. Of the 79 seeds, 77 passed. Both seeds of
``top_axil_regs`` failed, as listed among the known issues, and were not
counted. The run took 17 minutes with two jobs, most of it in the 13
testbench builds.

The following table gives the figures per unit after the exclusions.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Lines
     - Branches
     - Points excluded
   * - calu
     - 256 / 256 (100.0%)
     - 303 / 305 (99.3%)
     - 0
   * - common
     - 3 / 3 (100.0%)
     - 4 / 4 (100.0%)
     - 0
   * - ctl
     - 657 / 657 (100.0%)
     - 772 / 772 (100.0%)
     - 24
   * - dma
     - 537 / 537 (100.0%)
     - 539 / 540 (99.8%)
     - 3
   * - evt
     - 219 / 221 (99.1%)
     - 256 / 259 (98.8%)
     - 0
   * - mem
     - 84 / 84 (100.0%)
     - 98 / 98 (100.0%)
     - 0
   * - top
     - 64 / 64 (100.0%)
     - 54 / 54 (100.0%)
     - 0
   * - vlsu
     - 139 / 143 (97.2%)
     - 174 / 179 (97.2%)
     - 0
   * - vseq
     - 335 / 346 (96.8%)
     - 412 / 427 (96.5%)
     - 0
   * - xbar
     - 159 / 159 (100.0%)
     - 191 / 191 (100.0%)
     - 0
   * - Total
     - 2453 / 2470 (99.3%)
     - 2803 / 2829 (99.1%)
     - 27

The target is met on both counts. The front end, the code generator and the
MAC cluster are not built, so they have no figures. Packages and interfaces
hold no coverage point. The test plan's cover points are not measured yet,
because no testbench or checker holds a cover property or a covergroup. The
summary counts them from the data file once they are written.

Exclusions
==========

Three areas are excluded, as the following table shows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Code
     - Reason
   * - ``mbp_dma.sv``, default of the engine state case
     - The fourth encoding of the two-bit state is never entered after reset,
       and the default only returns it to idle
   * - ``mbp_dma_host.sv``, default of the host engine state case
     - Three of the eight encodings are never entered after reset, and the
       default only returns them to idle
   * - ``mbp_ctl_mul.sv``, ``rows_after`` and ``tree_levels``
     - Both functions only size the carry-save tree through localparams, so
       none of their statements runs in simulation

Uncovered code
==============

The uncovered lines and branches are listed in the following table with the
test that would reach them. Line numbers are those of the measured tree.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Location
     - Code
     - Test that would cover it
   * - ``mbp_vseq.sv`` 112 to 119 and 350 to 354
     - Stream setup of the MAC sequencer (``IS_MAC``)
     - The MAC cluster tests, once ``mbp_cmac`` is built
   * - ``mbp_vlsu.sv`` 101 and 105 to 108
     - Chip codes taken from a context (``CSRC_CTX``, ``CSRC_CTXB``)
     - ALU instructions with a context code source, once ``mbp_cgen`` is
       built
   * - ``mbp_vseq.sv`` 255 to 256
     - Write of the context base (``VCFG_CTXBASE``)
     - An ALU cluster case that writes the context base and reads it back
       through a context-indexed operation
   * - ``mbp_evt.sv`` 77 and 198
     - Defaults of the trigger register write and read decode
     - A trigger table access at an offset that is not one of the four
       registers, expecting an error response and no change
   * - ``mbp_evt_trig.sv`` 251
     - Late counter held at its maximum
     - A trigger that stays late until its late counter saturates
   * - ``mbp_calu.sv`` 58 and 59
     - Saturation of a result part to +32767 and to -32768
     - ALU datapath cases whose results overflow the 16-bit parts in both
       directions
   * - ``mbp_dma_wr.sv`` 342
     - Write fault with cause DECERR
     - A DMA write whose response is DECERR, beside the SLVERR of
       ``dma_write_error``
