Register unit (mdn_regs)
========================

``mdn_regs`` is the APB slave of the block. It holds the configuration and
control registers, builds ``cfg_o`` for the other units, sends table, clean and
die commands, keeps the error log and the event counters, and drives the
interrupt. The register map is in `Registers`_.

APB
---

The unit answers every access in its first access cycle. ``pready_o`` follows
the reset input, so it is low only while the block is in reset. ``prdata_o``
and ``pslverr_o`` are decoded from the address without a register, and a
write takes effect at the clock edge that ends its access cycle. An access in
the first cycle after reset ends is answered normally.

Configuration
-------------

``cfg_o`` carries the configuration registers at their stored widths (the
``_HI`` registers supply bits 39:32 of each DRAM address). ``cfg_o.enable`` is
``CTRL.ENABLE`` and the table-ready input together. Because the configuration
registers cannot change while ``CTRL.ENABLE`` is set, every field except
``enable`` is stable while ``cfg_o.enable`` is 1.

Commands
--------

A write to ``COMMAND`` or ``DIE_COMMAND`` produces one-cycle pulses in the next
cycle:

=============== ========================================= ===========================
Register bit    Output                                    Condition
=============== ========================================= ===========================
COMMAND[2:0]    ``table_cmd_valid_o`` and ``table_cmd_o`` Table not busy and no
                (the lowest set bit)                      table pulse in this cycle
COMMAND[3]      ``clean_o``                               Clean not busy and no
                                                          clean pulse in this cycle
DIE_COMMAND[0]  ``die_declare_valid_o``                   Always
DIE_COMMAND[1]  ``die_clear_valid_o``                     Always
=============== ========================================= ===========================

``die_declare_o``, ``die_clear_o`` and ``die_sel_o`` carry ``DIE_SELECT``.

``DIE_STATUS`` is decoded without a register from ``die_failed_mask_i`` and
``die_excl_mask_i`` at the selected die and from ``die_fail_count_i``. The
scheduler answers a change of ``die_sel_o`` with that die's count in the next
cycle, so a read that directly follows a ``DIE_SELECT`` write sees the new
die. ``EXCLUDED`` stays set after a program failure until ``CLEAR_EXCLUSION``
is written for the die, and a failed die reads as excluded too.

``STATUS.CREDIT_WAIT`` and ``SB_WAIT`` are ``credit_wait_i`` and
``sb_wait_i`` registered once. ``CREDIT_HELD`` and ``SB_HELD`` each keep a
flag that a read of ``STATUS`` sets and that clears in any cycle whose
registered wait is low. The read returns the flag and the registered wait
together, so it includes its own cycle. Both flags are reset low.

Error log
---------

The log is an ``mdn_fifo`` of 16 entries of 40 bits (640 bits of flops). A
round-robin arbiter over the nine error ports grants one port a cycle, and
``err_ready_o`` is high only for the granted port, whether the log has room or
not. A granted entry that finds the log full is dropped and counted. The
granted port is the first port with an entry at or after the port following
the last grant.

Interrupts and counters
-----------------------

``INT_STATUS`` bits are set by single-cycle causes: an entry entering the log,
``die_fail_evt_i``, ``table_done_i``, the falling edge of ``clean_busy_i`` and a
dropped entry. A set wins over a clear in the same cycle. ``irq_o`` is
``|(INT_STATUS & INT_ENABLE)`` without a register. The eight event counters
each add one for every cycle their event input is high.

Storage and timing
------------------

All state is flops: about 460 bits of configuration and control, 256 bits of
counters and the 640-bit log. A synthesis run of the default build at the slow
corner with a 1,876 ps clock met the period by its own estimate of the layout,
with 5,400 cells (1,370 of them flops) and 780 um2. Its longest path is an
event input into its 32-bit counter.

Verification
------------

The unit test (``dv/tests/regs``) keeps its own model of the register map
with access types, reset values and writable bits. It reads every register
after reset, with the first access in the first cycle after reset, writes and
reads back every register while disabled and while enabled, checks
``pslverr`` on unmapped and unaligned addresses and on locked writes, checks
``cfg_o`` field by field, the command and die pulses, the error log order
against its own round-robin model, the overflow count and the interrupt under
random events, and repeats the reset checks after a reset in the middle of
traffic. The counters are not taken through a wrap in the test.
