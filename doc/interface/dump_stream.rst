Epoch dump stream
-----------------

Every correlator bank writes its epoch dumps into a FIFO of its own, eight
dumps deep. An arbiter takes the dumps from the FIFOs one at a time into an
output register that feeds the tracking unit over a valid and ready
handshake, and copies them to the record builder for channels whose dump
records are enabled.

Normal operation
~~~~~~~~~~~~~~~~

A dump pushed by a bank in cycle ``c`` can be taken by the arbiter from
cycle ``c + 1``. When the output register is empty and free, the arbiter
looks at the FIFOs in round-robin order, starting with the bank after the
one served last (bank 0 first after reset), and moves the head of the first
non-empty FIFO into the output register. ``dump_valid_o`` rises in the next
cycle, and ``dump_o`` then holds that dump until the next load. A transfer
takes place in a cycle with ``dump_valid_o`` and ``dump_ready_i`` both high.

After a transfer in cycle ``t`` the output register stays unchanged and
``dump_valid_o`` stays low in cycles ``t + 1`` to ``t + 3``, so ``dump_o``
shows the transferred dump for four cycles, ``t`` to ``t + 3``. The next
dump is loaded at the end of cycle ``t + 3`` at the earliest, and so is
valid from ``t + 4``. Transfers are thus at least four cycles apart.
Tracking can hold ``dump_ready_i`` low for as long as it needs. ``dump_o``
is stable while it waits.

Dumps of one bank leave in the order they were pushed. There is no order
between banks beyond the round robin.

Record copy
~~~~~~~~~~~

``rec_valid_o`` is high in the cycle of a transfer when the dump's
``record_en`` bit is set. The bank copies that bit from the channel's
``CFG`` when it makes the dump.
The record builder reads ``dump_o`` during the four cycles ``t`` to
``t + 3``.

Overflow
~~~~~~~~

A dump pushed into a full FIFO is dropped, unless that FIFO is popped in
the same cycle, in which case the push is taken. In normal tracking a
channel dumps at most once per epoch, so this happens only after a stop and
a restart close to an epoch end. Each dropped dump gives one one-cycle
pulse on ``overflow_o``, which counts in ``DUMP_OVERFLOW_COUNT`` and sets
the ``DUMP_OVERFLOW`` status bit. The pulse of a drop in cycle ``c`` comes
in cycle ``c + 1``. When several banks drop in the same cycle, or drops
come faster than one per cycle, the pulses follow one per cycle. At most
65,535 pulses are kept waiting, as many as the 16-bit counter can hold.
Drops beyond that backlog give no pulse. Reset clears
the FIFOs, the output register and any waiting pulses.
