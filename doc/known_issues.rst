Known issues
============

Each line names a test, a missed target or a missing feature, and gives the
reason. A test named here still runs in ``make test``, and its failure is
reported without failing the run.

