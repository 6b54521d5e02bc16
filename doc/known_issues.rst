Known issues
============

Each line names a missing feature, a failing test or a missed target, with its reason. A test listed here also appears in ``dv/known_failures.txt``, so it runs in every ``make test`` without failing the run.

Features not built yet
----------------------

- PSS search and candidate manager: not built yet. Initial and neighbour jobs are decoded and counted but complete with status unsupported. The FFT engine's search port is tied off.
- Search-path review cases 3, 5 and 7 and second-review case R4 have their rules in the specification and their tests in the test plan, but cannot run until the search path exists.
- The coverage, formal and mutant targets and the layout flow (``make pnr``, ``make synth``) are not in place yet.
