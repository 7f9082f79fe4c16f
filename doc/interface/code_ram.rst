Code RAM
--------

The code RAM holds memory codes and secondary codes, 16,384 words of 32
bits in one single-port RAM. Firmware loads it through a window in the
register map, and the correlator banks read it to refill their code words.
The acquisition engine has a read port of its own. All of them share the
RAM port, one access per cycle.

Host window
~~~~~~~~~~~

Word ``i`` (0 to 16,383) is at byte address ``0x40000 + 4 i``, readable and
writable as a whole word. Chip ``k`` of a memory code is bit ``k mod 32`` of
its word, as given in the channel section. An address whose bits [1:0] are
not zero answers SLVERR in the next cycle, without a RAM access. Write
responses return zero read data. The contents are undefined after reset.

Arbitration and latency
~~~~~~~~~~~~~~~~~~~~~~~

There are ``NumBanks + 2`` requesters, numbered in this order: bank 0 to
bank ``NumBanks - 1``, the acquisition port, and the host window. A
requester raises its request with the word address and an 8-bit tag and
holds both until it sees its grant. A grant can come in the same cycle as
the request. The host window requests from the first cycle in which the
register bus presents an access, and takes the next access only after the
cycle in which it answered this one.

In every cycle with at least one request the arbiter grants exactly one
requester, the first one that requests in the order that starts after the
last granted requester and wraps around. After reset the search starts at
bank 0. With every requester asking, each one is therefore served once
every ``NumBanks + 2`` cycles.

The latency from grant to data is fixed at three cycles. For a bank or
acquisition read granted in cycle ``t``, ``bank_rvalid_o`` of that bank (or
``acq_rvalid_o``) is high for one cycle in ``t + 3`` and ``bank_rdata_o``
carries the word and the request's tag. ``bank_rdata_o`` is shared by all
readers and holds its value until the next bank or acquisition read
completes. A host access granted in cycle ``t`` is answered with
``rsp.ready`` in cycle ``t + 3``, whether it reads or writes.

Host writes against refills
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Accesses reach the RAM in the order of their grants, one per cycle. A read
therefore returns the new word when a host write to the same word was
granted in an earlier cycle, and the old word otherwise. A bank that
refills a word while firmware rewrites it sees one of the two whole words,
never a mix. Which one depends on the arbitration order in that cycle, so a
channel that reads a region being reloaded can mix old and new words from
one word to the next. Firmware that needs a clean switch stops the channel
first.
