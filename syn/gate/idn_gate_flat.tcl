# The synthesized boot netlist for the top-level bench in Verilator (make gate-boot-test),
# run as yosys -c: each standard cell instance replaced by the cell's logic function from
# its liberty file, in the module that instantiates it. Verilator's module inlining grows
# much faster than the number of cell instances (on an 87,000-cell unit netlist with the
# platform's cell models it spent 295 of its 680 s there; the boot netlist's 336,000 cell
# instances did not reach the C++ compile in 50 minutes); after this step the netlist's
# own modules hold plain gates and flops. The module hierarchy of the netlist is kept (the
# bench's binds name its buffer manager and tag table), and the RAM macros stay instances
# of their simulation models (rtl/common/tech/asap7). Environment: IDN_GATE_LIBS (the
# platform's liberty files), IDN_GATE_MACROS (macro models), IDN_NETLIST, IDN_GATE_OUT.
yosys -import
foreach lib $::env(IDN_GATE_LIBS) {
  read_liberty -overwrite -ignore_miss_func $lib
}
foreach macro $::env(IDN_GATE_MACROS) {
  read_verilog -sv -lib $macro
}
read_verilog $::env(IDN_NETLIST)
hierarchy -top idn_top_boot
# Keep every module of the netlist; flatten only the cells into them.
setattr -mod -set keep_hierarchy 1 idn_*
flatten
opt_clean -purge
write_verilog -noattr $::env(IDN_GATE_OUT)
