# Proofs of axl_fifo against its contract (doc/formal.rst): depth 1, 3 and 4, each with a
# registered output and with fall-through; 4-bit payload at depth 1 and 3, 8-bit at depth 4.
# Run from dv/formal (dv/scripts/formal.sh does): the paths below are relative to it.
[tasks]
d1_reg prove
d1_ft prove
d3_reg prove
d3_ft prove
d4_reg prove
d4_ft prove
cover_d3_reg cover
cover_d3_ft cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d1_reg: read_slang -f axl_fifo_prop.f -G Width=4 -G Depth=1 -G FallThrough=0
d1_ft: read_slang -f axl_fifo_prop.f -G Width=4 -G Depth=1 -G FallThrough=1
d3_reg: read_slang -f axl_fifo_prop.f -G Width=4 -G Depth=3 -G FallThrough=0
cover_d3_reg: read_slang -f axl_fifo_prop.f -G Width=4 -G Depth=3 -G FallThrough=0
d3_ft: read_slang -f axl_fifo_prop.f -G Width=4 -G Depth=3 -G FallThrough=1
cover_d3_ft: read_slang -f axl_fifo_prop.f -G Width=4 -G Depth=3 -G FallThrough=1
d4_reg: read_slang -f axl_fifo_prop.f -G Width=8 -G Depth=4 -G FallThrough=0
d4_ft: read_slang -f axl_fifo_prop.f -G Width=8 -G Depth=4 -G FallThrough=1
prep -top axl_fifo_prop
# The storage array as flops, so that a counterexample of abc pdr maps back to a trace.
memory_map

[files]
axl_assert.svh ../../rtl/include/axl_assert.svh
axl_pkg.sv ../../rtl/pkg/axl_pkg.sv
axl_fifo.sv ../../rtl/common/axl_fifo.sv
axl_cg_reg.sv ../../rtl/common/axl_cg_reg.sv
axl_fv.svh
axl_fifo_prop.sv
axl_fifo_prop.f
