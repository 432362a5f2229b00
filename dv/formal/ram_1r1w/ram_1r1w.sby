[tasks]
flops_old proof
flops_new proof
flops_undefined proof
regfile_old proof
regfile_new proof
regfile_undefined proof
split_old proof
pack2_old proof
pack2_new proof
pack2_undefined proof
pack4_old proof
pack4_new proof
pack4_undefined proof
sram_old proof
sram_new proof
sram_undefined proof
reach
held_hit_dropped fault
write_to_read_bank fault

[options]
proof: mode prove
proof: depth 2
reach: mode cover
reach: depth 6
fault: mode bmc
fault: depth 6
fault: expect fail
timeout 120

[engines]
smtbmc yices

[script]
fault: # Copies with a planted fault, stopped if a copy comes out unchanged
held_hit_dropped: exec -- sed -i.orig 's/(write_hit || held_hit)/write_hit/' tcl_ram_1r1w.sv
write_to_read_bank: exec -- sed -i.orig 's/? !read_bank :/? read_bank :/' tcl_ram_1r1w.sv
fault: exec -expect-return 1 -- cmp -s tcl_ram_1r1w.sv.orig tcl_ram_1r1w.sv
flops_old: read_slang -f sources.f -G Words=8 -G Bits=4 -G ReadDuringWrite=tcl_common_pkg::RdwOldData
flops_new: read_slang -f sources.f -G Words=8 -G Bits=4 -G ReadDuringWrite=tcl_common_pkg::RdwNewData
flops_undefined: read_slang -f sources.f -G Words=8 -G Bits=4 -G ReadDuringWrite=tcl_common_pkg::RdwUndefined
regfile_old: read_slang -f sources.f -G Words=64 -G Bits=24 -G ReadDuringWrite=tcl_common_pkg::RdwOldData
regfile_new: read_slang -f sources.f -G Words=64 -G Bits=24 -G ReadDuringWrite=tcl_common_pkg::RdwNewData
regfile_undefined: read_slang -f sources.f -G Words=64 -G Bits=24 -G ReadDuringWrite=tcl_common_pkg::RdwUndefined
split_old: read_slang -f sources.f -G Words=32 -G Bits=50 -G ReadDuringWrite=tcl_common_pkg::RdwOldData
pack2_old: read_slang -f sources.f -G Words=256 -G Bits=24 -G ReadDuringWrite=tcl_common_pkg::RdwOldData
pack2_new: read_slang -f sources.f -G Words=256 -G Bits=24 -G ReadDuringWrite=tcl_common_pkg::RdwNewData
pack2_undefined: read_slang -f sources.f -G Words=256 -G Bits=24 -G ReadDuringWrite=tcl_common_pkg::RdwUndefined
pack4_old: read_slang -f sources.f -G Words=64 -G Bits=9 -G ReadDuringWrite=tcl_common_pkg::RdwOldData
pack4_new: read_slang -f sources.f -G Words=64 -G Bits=9 -G ReadDuringWrite=tcl_common_pkg::RdwNewData
pack4_undefined: read_slang -f sources.f -G Words=64 -G Bits=9 -G ReadDuringWrite=tcl_common_pkg::RdwUndefined
sram_old: read_slang -f sources.f -G Words=128 -G Bits=33 -G Impl=tcl_common_pkg::RamSramPair -G ReadDuringWrite=tcl_common_pkg::RdwOldData
sram_new: read_slang -f sources.f -G Words=128 -G Bits=33 -G Impl=tcl_common_pkg::RamSramPair -G ReadDuringWrite=tcl_common_pkg::RdwNewData
sram_undefined: read_slang -f sources.f -G Words=128 -G Bits=33 -G Impl=tcl_common_pkg::RamSramPair -G ReadDuringWrite=tcl_common_pkg::RdwUndefined
reach: read_slang -f sources.f -G Words=256 -G Bits=24 -G ReadDuringWrite=tcl_common_pkg::RdwOldData
held_hit_dropped: read_slang -f sources.f -G Words=256 -G Bits=24 -G ReadDuringWrite=tcl_common_pkg::RdwOldData
write_to_read_bank: read_slang -f sources.f -G Words=128 -G Bits=33 -G Impl=tcl_common_pkg::RamSramPair -G ReadDuringWrite=tcl_common_pkg::RdwOldData
prep -top tcl_ram_1r1w_fv
fault: chformal -assert -remove t:$check n:read_follows_rule %d

[file sources.f]
-D SYNTHESIS
-D FORMAL
--top tcl_ram_1r1w_fv
tcl_common_pkg.sv
tcl_ram_1r1w.sv
tcl_ram_sp.sv
tcl_sram_macro.sv
tcl_regfile_macro.sv
tcl_asap7_regfile_model.sv
tcl_asap7_sram_model.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
fakeram7_128x64.sv
tcl_ram_1r1w_fv.sv

[files]
rtl/common/tcl_common_pkg.sv
rtl/common/tcl_ram_1r1w.sv
rtl/common/tcl_ram_sp.sv
rtl/common/tcl_sram_macro.sv
rtl/common/tcl_regfile_macro.sv
dv/formal/common/tcl_asap7_regfile_model.sv
dv/formal/common/tcl_asap7_sram_model.sv
rtl/asap7/fakeregfile_128x64.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/asap7/fakeram7_128x64.sv
dv/formal/ram_1r1w/tcl_ram_1r1w_fv.sv
