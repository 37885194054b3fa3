Verification
============

The engine is verified at two levels from the specification alone. The top
level runs ``gw_top`` against models of every neighbor and one transaction-level
reference model (:doc:`verification_top`). Unit testbenches are kept for the
hardest units: ``gw_rat`` with ``gw_freelist`` (:doc:`verification_rename`),
``gw_sched`` with ``gw_busy`` and ``gw_replay`` (:doc:`verification_sched`),
and the cap controller and register block (:doc:`verification_caps`). The
load replay protocol is model-checked in Murphi (:doc:`replay_protocol`). Every
testbench was written without reading the RTL bodies of the units it tests,
and its expected values come from its own model.

.. list-table:: Make targets
   :header-rows: 1

   * - Target
     - Content
     - In CI
   * - ``lint``
     - Verilator ``-Wall`` and slang on the full and small builds
     - yes
   * - ``elab``
     - Yosys reads both builds, fails on latches, loops, undriven or
       multiply driven nets
     - yes
   * - ``iss-check``
     - FP results of the ISS against an independent model, decoder table
     - yes
   * - ``test-rename``, ``test-sched``, ``test-capctl``, ``test-csr``
     - unit testbenches, full and small builds, fixed seeds, random initial
       state
     - yes
   * - ``test-top-smoke``, ``test-top-random``, ``test-top-iss``
     - top-level runs, fixed seeds, random initial state, reset under traffic
     - yes
   * - ``test-top-measure``
     - the four measured targets of the specification
     - yes, a missed target is reported as a known issue
   * - ``model``
     - Murphi models of the replay protocol
     - no
   * - ``formal``
     - SymbiYosys bounded proof of register ownership (small build, depth 6)
       and its cover points
     - no
   * - ``mutants``
     - deliberate one-line faults against their catching tests
     - no
   * - ``synth``, ``pnr``
     - synthesis and timing of the full build, layout of the small build
     - no

Formal
------

``formal/gw_owner.sby`` proves, on the small build (two threads, 24 registers
per file), that every register is exactly one of free, committed-mapped or
in flight. The wrapper ``formal/gw_owner.sv`` drives ``gw_rat`` and
``gw_freelist`` from free inputs shaped into legal rename, commit and recovery
traffic. The proof is bounded at depth 6, which covers allocation,
pre-selection, the R2 and DS stages and the start of checkpoint masks, but
does not reach a commit or a restore. Depth 7 did not finish in eleven
minutes and PDR did not converge in six, so no unbounded proof exists. The
same invariant is a concurrent assertion in ``gw_freelist_file`` and runs in
every simulation. ``make formal`` also reaches the six cover points
(mispredict and full flush with a commit of the same thread, two mispredicts
in one cycle, every checkpoint held, pre-select lists partly and fully empty).

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 30 one-line faults. These are
deliberate test bugs. Each is applied to a copy of the tree by
``dv/mutants/run.sh`` and run against the test named in its row, and never
touches the product. The lines were drawn once by ``dv/mutants/draw.py``
with ``shuf`` and a fixed random source, 15 from control logic and 15 from
data paths, across the unit files, and each fault was picked from the fixed
operator list of that script. The table was committed before any run. A row
is dropped only when its fault does not build or its text is gone from the
file. A failure of the named test is a kill. A build error is not, and the
top-level tests end on their own cycle watchdog.

@MUTANTS@

Coverage
--------

Line and branch coverage of the RTL has not been measured. The coverage
target of the specification (90% of lines and branches) is open and listed in
:doc:`known_issues`.
