Rules for units not built yet
-----------------------------

The notch filters, the gain unit, the lock and quality unit and the aiding
port are not in the RTL yet. The rules below are
part of the specification already, because they settle cases found in the
plan, and their tests are listed in the test plan as not yet runnable.

C/N0 estimate before secondary sync
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The C/N0 estimator forms its signal power from products of prompt values
that carry the same data symbol and secondary chip. On a component whose
symbol lasts one epoch (E1-B), or whose secondary code is not yet
synchronized (E1-C, L5 pilot), the product is taken between the two
half-epoch prompts of the same epoch, never between consecutive epochs.
Consecutive epochs there carry unrelated signs, so their product averages
to a fraction of the signal power that depends on the code (1/25 for the E1-C
secondary code and zero for the 20-chip L5 pilot code), which would stop a
strong channel as lost. Products of consecutive epoch prompts remain allowed
where the symbol spans several epochs and before bit sync (GPS C/A), where
their bias is the known 0.2 dB. The target is the same in every case: within
1 dB of truth from 25 to 45 dB-Hz after 1 s.

Aiding rate on enable and disable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When aiding is enabled or disabled, the bank folds the aiding rate into or
out of its loop rate word ``R`` on the same sample on which it folds the
aiding frequency into or out of ``F``. The dumps carry the aiding rate
together with the aiding frequency, and the loop engine rebases its rate
state as well as its frequency state. Without this the NCO rate doubles (or
vanishes) on enable, for example 1,030 Hz/s instead of 515 Hz/s, and a
3-state loop at 18 Hz slips within about 30 ms.

Floor of the aided jerk variance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The gain unit clamps ``q_a = k^2 j_M^2 T`` to a programmable, nonzero
minimum before it selects the coefficient row and before the Riccati
recursion. With a reported jerk of zero the rate variance would otherwise
have no source, the third Kalman gain would decay towards zero, and a later
error in the aided rate (5 Hz/s) would leave a standing phase error of about
20 degrees at 5 Hz.
