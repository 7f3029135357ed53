Integration guide
=================

Deliverables
------------

* ``rtl/`` the design: ``rtl/ers.f`` lists every source in compile order; ``rtl/cfg/enterprise.f``
  and ``rtl/cfg/boot.f`` add the parameters of the two shipped configurations.
* ``dv/`` the testbench (not needed for integration), ``sw/`` the register header and a small
  driver, ``syn/`` and ``lint/`` the flow settings.

Top level
---------

``ers_top`` has flat ports only:

==================  =========  =================================================================
port group          clock      notes
==================  =========  =================================================================
reg_clk, reg_rst_n  -          register clock (100 MHz) and its active-low reset
s_axil_*            reg_clk    AXI4-Lite subordinate, 32-bit data, 16-bit byte address; PROT
                               accepted and ignored; SLVERR for unmapped or refused accesses
irq_cq[N_QUEUES]    reg_clk    level, per queue completion interrupt
irq_error           reg_clk    level, error interrupt (``ERR_CAUSE``)
irq_halt            reg_clk    level, debug-halt interrupt
core_clk,           -          core clock (500 MHz) and its active-low reset
core_rst_n
m_axi_*             core_clk   AXI4 manager: ``AXI_DW`` data, 64-bit address, 4-bit ID, INCR
                               bursts of up to 16 beats, never across 4 KB; CACHE 0011, PROT 000,
                               LOCK 0
==================  =========  =================================================================

The two clocks are asynchronous to each other; every crossing is inside ``ers_regs`` through
the common synchronizer cells (``ers_sync2``, ``ers_cdc_handshake``, ``ers_rst_sync``). Each
reset input is synchronized in its own domain; assert both resets together, for at least three
cycles of the slower clock.

Bring-up
--------

1. Release both resets. The shipped profiles are computed after reset: wait until their
   ``PROF_STATE`` reads valid.
2. Program further profiles (``FIELD``, ``N``, ``K``, ``FCR``, ``PUNCT``, then ``COMMIT``) and
   wait for valid.
3. Per queue: SQ and CQ base and size, ``ADDR_EXT``, ``WEIGHT``, ``COAL``, then ``Q_CTRL.ENABLE``.
4. Set ``CTRL.ENABLE``; enable interrupts in ``IRQ_ENABLE`` and ``CQ_IRQ_ENABLE``.
5. Write descriptors into the SQ ring and the new tail into ``SQ_TAIL``; consume completion
   entries by their phase bit and return them with ``CQ_HEAD``.

See ``sw/ers_regs.h`` and ``sw/ers_drv.c`` for the same sequence in C.
