Rules for units not built yet
-----------------------------

The aiding port is not in the RTL yet. The rule below is part of the
specification already, because it settles a case found in the plan, and its
test is listed in the test plan as not yet runnable.

Aiding rate on enable and disable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When aiding is enabled or disabled, the bank folds the aiding rate into or
out of its loop rate word ``R`` on the same sample on which it folds the
aiding frequency into or out of ``F``. The dumps carry the aiding rate
together with the aiding frequency, and the loop engine rebases its rate
state as well as its frequency state. Without this the NCO rate doubles (or
vanishes) on enable, for example 1,030 Hz/s instead of 515 Hz/s, and a
3-state loop at 18 Hz slips within about 30 ms.
