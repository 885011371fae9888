==============================
Jarafuel-PIFO verification
==============================

1 Running the tests
===================

The checks run from the top of the repository. The continuous-integration
script ``.ci/run`` installs the Debian packages they need and runs
``make lint elab test``. Build products and logs are written below ``build/``.

The make targets are listed in the table below.

=========== ===================================================================
Target      Checks
=========== ===================================================================
lint        Verilator ``--lint-only -Wall`` and slang ``-Wextra`` on the full
            and small builds, and on the full build with its RAMs tiled onto
            the ASAP7 macros. Every warning is an error unless
            ``rtl/lint_waivers.vlt`` waives it with a reason.
elab        Yosys elaboration of the full build (RAMs tiled onto the macros,
            which are black boxes) and of the small build. Any latch,
            combinational loop, undriven or multiply driven net fails it.
test        Every self-checking test below ``dv/``.
synth       Full-size synthesis and timing at the slow corner. Not part of
            continuous integration.
pnr         The OpenROAD flow on the small build. Not part of continuous
            integration.
=========== ===================================================================

``JOBS`` sets how many tests are built and run at once (2 by default, the
number of cores in continuous integration).

1.1 Adding a test
-----------------

Every directory below ``dv/`` may hold a ``rules.mk``, which the Makefile
includes. The fragment appends test names to ``TESTS``, gives make rules for
the files the tests need, and sets the variables in the table below for each
test name *T*. Build products go to ``$(BUILD)/<directory>/``, and
``dv/ram/rules.mk`` is a complete example.

============= =================================================================
Variable      Meaning
============= =================================================================
T_DEPS        files the test needs, built by rules in the fragment
T_CMD         one command, run from the top of the repository, that runs the
              test
T_TIMEOUT     seconds before the run is stopped, 600 when unset
============= =================================================================

A test passes when its command exits with status 0 and prints a line that
starts with ``PASS`` and none that starts with ``FAIL``. A failed build, a
crash and a time-out are failures. Each result is printed as ``PASS <name>``
or ``FAIL <name>``, the output of a failing test is kept in
``build/results/<name>.log``, and ``make test`` ends with the line
``N passed, N failed``. The target fails when a test failed or when no test
ran.

``VERILATOR_TEST_FLAGS`` holds the flags for a Verilator test build: a
binary with timing and assertions, and X values replaced by random ones.

1.2 Known failures
------------------

``dv/known_failures.txt`` lists tests that are known to fail, one a line: the
test name, then the reason. Such a test still runs. Its result is printed as
``XFAIL <name>`` and does not fail the run. When it passes, the result is
``XPASS <name>``, which fails the run until the line is removed.
