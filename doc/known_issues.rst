Known issues
============

Every failing test, missed target and feature not yet built is listed here with its reason. A test
listed here still runs in ``make test``; its failure is reported but does not fail the suite.

Tests
-----

Targets
-------

Features not built yet
----------------------
