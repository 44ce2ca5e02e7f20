============
Known issues
============

Every failing test, missed target and feature not yet built, a line and a reason
each. A run listed here as ``test:NAME/RUN`` still runs in ``make test``; its failure
is reported as KNOWN-FAIL and kept out of the failed count.

Failing tests
=============

None.

Missed targets
==============

None measured as missed. Timing has been measured before placement only (see
`Not yet built`_).

Not yet built
=============

- ``make coverage``: line and branch coverage of the RTL (target 90%) and the
  verification plan's cover points read from the coverage data are not measured.
  Tests print their cover counts as INFO or MEASURE lines only.
- ``make mutants``: the 30 one-line RTL faults with their table are not built.
- ``make pnr``: no place-and-route run; no post-layout setup or hold figure at either
  corner; no gate-level simulation of the synthesized netlist.
- sigrok-cli decoding of the harness's pin traces: the top-level harness dumps no
  pin trace yet and no decode is run.
