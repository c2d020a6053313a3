# Proofs of axl_spill_reg against its contract (doc/formal.rst): 1-bit and 8-bit payload.
# Run from dv/formal (dv/scripts/formal.sh does): the paths below are relative to it.
[tasks]
w1 prove
w8 prove
cover_w8 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 10

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
w1: read_slang -f axl_spill_reg_prop.f -G Width=1
w8: read_slang -f axl_spill_reg_prop.f -G Width=8
cover_w8: read_slang -f axl_spill_reg_prop.f -G Width=8
prep -top axl_spill_reg_prop

[files]
axl_assert.svh ../../rtl/include/axl_assert.svh
axl_pkg.sv ../../rtl/pkg/axl_pkg.sv
axl_spill_reg.sv ../../rtl/common/axl_spill_reg.sv
axl_cg_reg.sv ../../rtl/common/axl_cg_reg.sv
axl_fv.svh
axl_spill_reg_prop.sv
axl_spill_reg_prop.f
