# Equivalence of mutant m26 of dv/mutants/mutants.tsv (ARCACHE replaced by zero in the read
# request of every port, rtl/top/axl_l2c.sv) with the unmodified design, on the top level in the
# configuration of the row (the smallest design that holds the line). dv/scripts/mutant_eqy.sh
# fills @GOLD_F@ and @GATE_F@ (flat file lists of the unmodified design and of the mutant's
# copy, which differ in the mutated file only; the script checks it) and @PARAMS@ (the
# configuration's parameters from cfg.mk), and runs eqy; doc/test_plan.rst, "Mutants".
#
# Both sides get the same preparation. The hierarchy is kept; the request's path (the top, the
# port front ends and their read split with its request queue) is flattened into the top, and
# every other module instance becomes a black box: their sources are the same on both sides,
# so equal inputs give equal outputs, and eqy proves their inputs equal. The flattened logic is
# mapped to single-bit cells, so that opt_clean removes every cell whose output reaches neither
# an output port nor a black box, bit by bit (a word-wide queue or register would keep a field
# that no logic reads). The gold script then asserts that neither an output port nor a black
# box lies in the fan-out of ARCACHE, on a copy whose wires are split into single bits (the
# cone of a multi-bit wire takes every reader of any of its bits, such as the front end's
# AxUSER default select). The wires that still carry the field after that (the request
# structure on its way into the read split) hold ARCACHE in gold and zero in the
# mutant and drive nothing; they are not matched. Every other net is matched, and every output
# port and black-box input is proved equal, each by Yosys' SAT-based temporal induction. The
# [collect] rule joins the bits of each matched net into one partition (552 partitions on
# Controller instead of 16,138 single-bit ones; a partition proves all its bits from the
# matched nets that drive it, so the proof is the same, with fewer and larger problems). The
# scope-information cells of the flattened modules are deleted (they hold no logic).
# Measured on Controller with EQY_JOBS=2 (dv/scripts/mutants.sh dv/mutants/mutants.tsv OUT
# m26): the proof 70 s, the row 186 s (two builds, the test runs and the proof), against
# 1,125 s for the row and 1,079 s for the proof alone (dv/scripts/mutant_eqy.sh) with
# single-bit partitions.

[gold]
read_slang --keep-hierarchy -D SYNTHESIS -f @GOLD_F@ --top axl_l2c @PARAMS@
hierarchy -top axl_l2c
proc
setattr -set keep_hierarchy 1 t:axl_*
setattr -unset keep_hierarchy axl_l2c/t:axl_port_fe*
setattr -unset keep_hierarchy axl_port_fe*/t:axl_fe_rd_split*
setattr -unset keep_hierarchy axl_fe_rd_split*/t:*
flatten
hierarchy -top axl_l2c
blackbox * axl_l2c %d
memory -nomap
memory_map
opt_clean
techmap
opt_clean
delete t:$scopeinfo
design -save prepared
splitnets
select -assert-none w:s_axi_arcache_i %co* o:* %i
select -assert-none w:s_axi_arcache_i %co* t:axl_* %i
design -load prepared

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -f @GATE_F@ --top axl_l2c @PARAMS@
hierarchy -top axl_l2c
proc
setattr -set keep_hierarchy 1 t:axl_*
setattr -unset keep_hierarchy axl_l2c/t:axl_port_fe*
setattr -unset keep_hierarchy axl_port_fe*/t:axl_fe_rd_split*
setattr -unset keep_hierarchy axl_fe_rd_split*/t:*
flatten
hierarchy -top axl_l2c
blackbox * axl_l2c %d
memory -nomap
memory_map
opt_clean
techmap
opt_clean
delete t:$scopeinfo

[match axl_l2c]
gold-nomatch /gen_port\[[0-9]+\]\.(ar|u_fe\.ar_i|u_fe\.ar_in|u_fe\.u_rd_split\.ar_i|u_fe\.u_rd_split\.u_ar_queue\.in_data_i)/
gate-nomatch /gen_port\[[0-9]+\]\.(ar|u_fe\.ar_i|u_fe\.ar_in|u_fe\.u_rd_split\.ar_i|u_fe\.u_rd_split\.u_ar_queue\.in_data_i)/

[collect *]
join *

[strategy sat]
use sat
depth 2
