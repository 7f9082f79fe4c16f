Lourdes-GNSS interface specification
====================================

Lourdes-GNSS is one synchronous block on one clock. Front-end samples of two
bands arrive on a strobe every eighth cycle, so a sample period has eight
cycles, called slots 0 to 7. Channel ``c`` lives in correlator bank ``c[5:3]``
and is processed in slot ``c[2:0]``. Everything slower than a sample (epoch
dumps, NCO updates, records) moves on streams between units.

This document specifies what is seen at the ports and registers. Unit
sections are kept in ``doc/interface/`` and included below. Numbers that
verification needs are given once, in the section that owns them.

Conventions
-----------

* Register addresses are byte addresses on the 32-bit register bus. Every
  register is 32 bits wide and must be accessed as a whole word. Bits outside
  the listed fields are ignored on write and read as zero.
* Access types: RW (read and write), RO (read only, writes answer SLVERR),
  WO (write only, reads return zero), W1C (write one to clear), W1S (write
  one to trigger).
* A field value that "is used as" another value reads back as written, and
  only the unit's use of it changes. For example, a bit period of 0 in
  ``TRACK_CFG`` is used as 1 and reads back as 0.
* Fixed-point words give their LSB weight. "cycles/sample" is carrier
  cycles per front-end sample, "chips/sample" is code chips per sample.
* Samples are 4-bit two's complement, ``I`` and ``Q``, at 48 Msps.
* A "sample index" is the 64-bit count of samples at the correlator input
  (after input conditioning). It is the one time reference of the block.

Top-level ports (full build)
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 384 MHz in the reference flow
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset, released synchronously inside
   * - ``sample_strobe_i``
     - in
     - 1
     - High for one cycle with each new front-end sample, every eighth cycle
   * - ``l1_i_i``, ``l1_q_i``
     - in
     - 4 each
     - L1/E1 sample, two's complement, valid on the strobe cycle
   * - ``l5_i_i``, ``l5_q_i``
     - in
     - 4 each
     - L5/E5a sample, two's complement, valid on the strobe cycle
   * - ``s_axil_*``
     - \-
     - \-
     - AXI4-Lite slave, 20-bit address, 32-bit data (``awaddr``, ``awprot``,
       ``awvalid``, ``awready``, ``wdata``, ``wstrb``, ``wvalid``,
       ``wready``, ``bresp``, ``bvalid``, ``bready``, ``araddr``, ``arprot``,
       ``arvalid``, ``arready``, ``rdata``, ``rresp``, ``rvalid``, ``rready``)
   * - ``m_axi_*``
     - \-
     - \-
     - AXI4 master, write channels only, 40-bit address, 64-bit data, 4-bit
       ID (``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``,
       ``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``,
       ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``,
       ``bvalid``, ``bready``)
   * - ``s_axis_aid_*``
     - \-
     - \-
     - AXI4-Stream aiding slave, 128-bit ``tdata``, ``tvalid``, ``tready``,
       ``tlast``
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of enabled sticky status bits

All inputs are sampled on the rising edge of ``clk_i`` and all outputs are
driven from flops.

Reset
-----

``rst_ni`` is asynchronous and active low. It is released through a
two-flop reset synchronizer, so the logic leaves reset on the second rising
edge after ``rst_ni`` rises. While reset is asserted, and until the
synchronized reset is released, no port accepts a transfer:
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axis_aid_tready``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``s_axil_bvalid``,
``s_axil_rvalid`` and ``irq_o`` are low. There is one clock domain and one
reset, so no part of the block is reset alone. Channel stop, DMA disable and
acquisition abort are the soft resets of their units, described in their
sections.

After reset every channel is idle, every sticky status bit and counter is
zero, the sample index is zero, and the contents of every RAM are undefined.
The code RAM must be loaded before a channel that reads it is started. A
register access may start in the first cycle after reset is released.

Sample strobe and sample index
------------------------------

The strobe must arrive exactly every eighth cycle. The slot counter
resynchronizes on every strobe. A strobe that comes after fewer or more than
eight cycles sets the sticky ``SAMPLE_TIMING`` status bit, counts in
``SAMPLE_TIMING_COUNT`` and is still taken as a sample. The first strobe
after reset is never an error.

Input conditioning has a fixed latency in samples (given in its section).
Each conditioned sample of both bands is registered into the sample bus,
with its sample index, and held for eight cycles. The first sample that
reaches the sample bus after reset has index 0.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Region
     - Base
     - Owner section
   * - Global
     - 0x00000
     - `Global registers`_
   * - Input conditioning
     - 0x01000 (L1), 0x01800 (L5)
     - `Input conditioning`_
   * - Measurements and DMA
     - 0x02000
     - `Measurements and DMA`_
   * - Acquisition
     - 0x03000
     - `Acquisition engine`_
   * - Tracking, global
     - 0x04000
     - `Tracking`_
   * - Gain unit, global
     - 0x05000
     - `Gain unit`_
   * - Lock and mode, global
     - 0x06000
     - `Lock and quality`_
   * - Aiding
     - 0x07000
     - `Aiding`_ (full build only)
   * - Channels
     - 0x10000 + 0x100 x channel
     - `Tracking channels`_
   * - Tracking, per channel
     - 0x20000 + 0x100 x channel
     - `Tracking`_
   * - Lock and mode, per channel
     - 0x30000 + 0x100 x channel
     - `Lock and quality`_
   * - Code RAM window
     - 0x40000 to 0x4FFFF
     - `Code RAM`_
   * - Gain unit, per channel
     - 0x50000 + 0x100 x channel
     - `Gain unit`_

Every address outside the regions, and every unassigned address inside
them, answers SLVERR on read and write and changes nothing.

The register slave hands one access at a time to the unit that owns its
region, and every unit answers within 64 cycles of the request. So an
access that has left the slave's input slots is answered on B or R at most
65 cycles later, or later only while the master holds ``bready`` or
``rready`` low for an earlier response.

.. include:: interface/global.rst
.. include:: interface/input_cond.rst
.. include:: interface/code_ram.rst
.. include:: interface/acq.rst
.. include:: interface/channel.rst
.. include:: interface/aiding.rst
.. include:: interface/dump_stream.rst
.. include:: interface/tracking.rst
.. include:: interface/lock.rst
.. include:: interface/gain.rst
.. include:: interface/records.rst
.. include:: interface/compact.rst
