# Port read side as in cmb_axi_port_rd.sby, bounded deeper outside CI: 14 cycles
[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top cmb_axi_port_rd_prove cmb_pkg.sv cmb_ram_sp.sv cmb_ram_rf.sv cmb_line_fifo.sv cmb_first_set.sv cmb_burst_split.sv cmb_axi_port_rd.sv cmb_axi_port_rd_prove.sv
prep -top cmb_axi_port_rd_prove -flatten
# Line data plays no part in ordering, so the return bank slices are cut out and their read data left free
delete t:$mem_v2 r:WIDTH=64 %i
# Registers without reset and the slot register file start at zero, as if reset.
# The RTL writes each of them before it reads it.
memory_map
opt_clean
setundef -zero -init

[files]
../rtl/cmb_pkg.sv
../rtl/cmb_ram_sp.sv
../rtl/cmb_line_fifo.sv
../rtl/cmb_burst_split.sv
../rtl/cmb_ram_rf.sv
../rtl/cmb_first_set.sv
../rtl/cmb_axi_port_rd.sv
cmb_axi_port_rd_prove.sv
