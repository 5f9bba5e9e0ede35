.. =============================================================================
.. known_issues.rst: open issues and expected test failures
.. =============================================================================

============
Known issues
============

1. Expected test failures
=========================

A test that is expected to fail is listed as a bullet of the following form,
which the test runner reads::

    * Test ``name``: reason

The runner reports such a failure as KNOWN and does not count it as failed.
A listed test that passes is reported as XPASS.

2. Other issues
===============

