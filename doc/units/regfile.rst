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

The writeback buffer drives ``wb_wr_en/entry/data`` during WB1. The arrays
take them into a write register on the ungated clock at the end of WB1 and
write the bank from that register at the end of the next cycle, so the write
decode and the write data of the array start from flops. The enables of the
write register are reset. Its entry and data flops have no enable and load
in every cycle, because the array ignores them while the enable flop is low,
and they hold no control state. The two ports of a bank never name the same
entry in one cycle.

=====================  ==========================================
Cycle                  Result accepted on the bus in W
=====================  ==========================================
W+1                    WB1, ``wb_wr_en`` of its port
W+2                    Write register, bank written at the end
W+3                    Read from the bank
=====================  ==========================================

A read in R1 of W+2 still returns the old value, and the write register
answers no lookup. The read sources of the arbiter cover that cycle: a
request in R0 of W+1 takes the value from WB1, and a request in R0 of W+2
reads the bank in R1 of W+3.

The read arbiter registers ``ra_rd_en/entry`` at the end of R0, together
with the read port of every operand (``ra_opnd_sel``) and of every FP fill
lane (``ra_fill_sel``), each given as ``bank*2 + port``. In R1 the arrays
read the enabled ports and select the port of each operand and fill lane,
and ``rf_opnd_data`` and ``rf_fill_data`` return combinationally. The
arbiter registers ``rf_opnd_data`` at the end of R1 as it is, and the FP
register cache registers ``rf_fill_data``, so the bank read ends in flops of
its receivers. The integer arrays drive ``rf_fill_data`` low.

A port that is not enabled reads zero, and so does an operand or fill lane
that names it. The select of an operand that reads no bank is not
specified, because the arbiter does not use its value. While ``pm_iso[b]``
is high the read data of bank ``b`` is clamped to zero by the wrapper, as
the isolation cells of a gated domain would.

Clock gating
------------

The clock of bank ``b`` runs exactly in the cycles in which its write
register holds a write and the bank is powered. The power manager computes
``pm_bank_clk_en[b]`` from its own registered copy of the bank's write
enables and its bank state flops, so the enable is one AND of flops and no
path runs from the writeback buffer into the clock gates. The bank stays powered
and not isolated in the cycle after its last write port use, because the
power manager closes a bank for three cycles and stops writes in the third.
Reads are combinational and need no clock. A write to a bank that is not
powered is lost, which the checker flags.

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
wb_wr_en/entry/data    in      Two write ports per bank, registered
ra_rd_en/entry         in      Two read ports per bank, R1
ra_opnd_sel            in      Read port of each operand, R1
rf_opnd_data           out     Bank value of each operand, combinational
ra_fill_sel            in      Read port of each FP fill lane, R1
rf_fill_data           out     Bank value of each fill lane, combinational
pm_bank_on             in      Bank powered, for the checker
pm_bank_clk_en         in      Bank clock enable, an AND of flops
pm_switch_ack          in      Power switch acknowledge, simulation model
pm_iso                 in      Isolation, clamps read data to zero
=====================  ======  =============================================

Timing
------

The write register ends the write ports of the writeback buffer in flops on
the ungated clock, so the array write decode and data start from flops of
the register file. The bank read starts from the read arbiter's port flops
and ends in its R2 operand registers. Each port reads through a mux tree on
its address bits, with the port enable and the isolation clamp after it,
and each operand then takes one of the ``2*NUM_BANKS`` ports on its
registered select. Both border nets of the read keep the rule, and the file
has the time between the two split times of ``syn/alp_unit.sdc``.

In synthesis of the unit alone the worst path on ideal clocks is the bank
clock enable from ``pm_bank_clk_en`` into the clock gate. On the layout
estimate it is the isolation input ``pm_iso`` and the read addresses
``ra_rd_entry`` into the bank wrappers, both unit inputs that leave flops of
other units. The README and the Physical design document give the figures.

Checks
------

The bound checker ``alp_regfile_sva`` asserts that the write register takes
every port write, that its two ports of a bank never name one entry, that an
array write goes only to a bank that is clocked, powered, acknowledged and
not isolated, that a read names a powered bank that is not isolated, and that
every enabled port names an entry below the bank size.
The limit of two reads and two writes per bank is set by the port widths and
is not asserted. The arrays are exercised by the writeback unit testbench.
