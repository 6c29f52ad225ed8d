Register arrays
===============

The register arrays (``alp_regfile``, prefix ``rf_``) hold the values of one
register class in ``NUM_BANKS`` banks. Each bank is a flop array behind the
RAM wrapper ``alp_ram_2r2w`` with two read and two write ports, and has its
own clock gate behind the wrapper ``alp_clkgate``. There is one instance per
class, chosen by ``IS_FP``.

==============  ==============  ==============
Build           Integer         FP
==============  ==============  ==============
Large           8 x 36 x 64     8 x 32 x 64
Small           4 x 40 x 64     4 x 32 x 64
==============  ==============  ==============

A bank is at most 40 x 64 = 2,560 bits and needs two write ports, so it stays
in flops and maps to no memory macro.

Writes and reads
----------------

The writeback buffer drives ``wb_wr_en/entry/data`` during WB1, and the
write takes place at the clock edge that ends WB1. The two ports of a bank
never name the same entry in one cycle.

The read arbiter registers ``ra_rd_en/entry`` at the end of R0, and
``rf_rd_data`` returns combinationally in R1. A port that is not enabled
reads zero. While ``pm_iso[b]`` is high the read data of bank ``b`` is
clamped to zero by the wrapper, as the isolation cells of a gated domain
would.

Clock gating
------------

The clock of bank ``b`` is enabled only in cycles in which the bank is
powered (``pm_bank_on[b]``) and at least one of its write ports is used.
Reads are combinational and need no clock. A write to a bank that is not
powered is therefore lost, which the checker flags.

The clock gate is a latch that is transparent while the clock is low,
followed by an AND with the clock. Its test enable is tied low in the arrays.
Synthesis defines ``ALP_CLKGATE_CELL`` to map the wrapper to the integrated
clock gate of the library (``ICGx1_ASAP7_75t_R``), and lint reads the
wrapper as a black box.

Power-off model
---------------

The array has no reset because it holds data only. No control signal depends
on its contents, and the writeback buffer and queue carry their own reset
valid bits.

In simulation only, the RAM wrapper marks every entry stale when the bank's
switch acknowledge (``pm_switch_ack[b]``) falls, and a stale entry reads back
inverted until it is written again. A value that is read after the bank was
switched off therefore shows up as a wrong operand. Retention keeps the
acknowledge high, so retained contents read back unchanged. Synthesis sees a
plain array.

Ports
-----

=====================  ======  =============================================
Port                   Dir     Meaning
=====================  ======  =============================================
wb_wr_en/entry/data    in      Two write ports per bank
ra_rd_en/entry         in      Two read ports per bank, R1
rf_rd_data             out     Read data, combinational
pm_bank_on             in      Bank powered, enables its clock gate
pm_switch_ack          in      Power switch acknowledge, simulation model
pm_iso                 in      Isolation, clamps read data to zero
=====================  ======  =============================================

Checks
------

The bound checker ``alp_regfile_sva`` asserts that the two write ports of a
bank never name one entry, that a write goes only to a bank that is powered,
acknowledged and not isolated, that a read names a powered bank that is not
isolated, and that every enabled port names an entry below the bank size.
The limit of two reads and two writes per bank is set by the port widths and
is not asserted. The arrays are exercised by the writeback unit testbench.
