# =============================================================================
# pack_m44.sby : transmit packer equal to its mutant m44
# =============================================================================

# Every register of the mutant copy is taken out and its output tied to the
# original's register, 177 register cells in all. The count is checked, so
# a register added to the packer stops the job until it is tied as well.

[options]
mode    prove
depth   1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DFRP_NO_ASSERT --top frp_formal_pack_m44 frp_pkg.sv frp_dl_tx_pkg.sv frp_dl_tx_pack.sv frp_dl_tx_pack_m44.sv frp_formal_pack_m44.sv
prep -top frp_formal_pack_m44
select -set mutant_regs w:u_mutant.*_q %ci1 c:* %i
select -assert-count 177 @mutant_regs
delete @mutant_regs
connect -set u_mutant.ring_q u_gold.ring_q
connect -set u_mutant.wr_q u_gold.wr_q
connect -set u_mutant.rd_q u_gold.rd_q
connect -set u_mutant.fill_q u_gold.fill_q
connect -set u_mutant.sop_count_q u_gold.sop_count_q
connect -set u_mutant.sop_pos_q u_gold.sop_pos_q
connect -set u_mutant.sop_dllp_q u_gold.sop_dllp_q
connect -set u_mutant.eop_count_q u_gold.eop_count_q
connect -set u_mutant.eop_pos_q u_gold.eop_pos_q
connect -set u_mutant.open_q u_gold.open_q
connect -set u_mutant.open_replay_q u_gold.open_replay_q
opt_clean
opt_merge
opt_clean

[files]
rtl/common/frp_pkg.sv
rtl/common/frp_assert.svh
rtl/dl_tx/frp_dl_tx_pkg.sv
rtl/dl_tx/frp_dl_tx_pack.sv
build/formal/mutant/frp_dl_tx_pack_m44.sv
dv/formal/frp_formal_pack_m44.sv
