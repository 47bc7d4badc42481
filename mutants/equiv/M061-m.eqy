# ============================================================================
# M061-m.eqy : cas_decode of build M against mutant row M061
# ============================================================================

# Registers are split by field, so that fields with no reader drop out of both
# sides before matching.
[gold]
read_slang --top cas_decode {gold}/rtl/common/cas_pkg.sv {gold}/rtl/decode/cas_decode_pkg.sv {gold}/rtl/vector/cas_vector_pkg.sv {gold}/rtl/decode/cas_dec_s.sv {gold}/rtl/decode/cas_dec_ls.sv {gold}/rtl/decode/cas_dec_v.sv {gold}/rtl/decode/cas_steer.sv {gold}/rtl/decode/cas_regfile.sv {gold}/rtl/decode/cas_scoreboard.sv {gold}/rtl/decode/cas_bypass.sv {gold}/rtl/decode/cas_commit.sv {gold}/rtl/decode/cas_operands.sv {gold}/rtl/decode/cas_pipe.sv {gold}/rtl/decode/cas_decode.sv
prep -flatten -top cas_decode
memory_map
opt_clean
splitcells
opt_clean

[gate]
read_slang --top cas_decode {gate}/rtl/common/cas_pkg.sv {gate}/rtl/decode/cas_decode_pkg.sv {gate}/rtl/vector/cas_vector_pkg.sv {gate}/rtl/decode/cas_dec_s.sv {gate}/rtl/decode/cas_dec_ls.sv {gate}/rtl/decode/cas_dec_v.sv {gate}/rtl/decode/cas_steer.sv {gate}/rtl/decode/cas_regfile.sv {gate}/rtl/decode/cas_scoreboard.sv {gate}/rtl/decode/cas_bypass.sv {gate}/rtl/decode/cas_commit.sv {gate}/rtl/decode/cas_operands.sv {gate}/rtl/decode/cas_pipe.sv {gate}/rtl/decode/cas_decode.sv
prep -flatten -top cas_decode
memory_map
opt_clean
splitcells
opt_clean

# Ports and registers only, one partition each
[match *]
nodefault
gold-match clk
gold-match count_final
gold-match count_reg
gold-match count_value
gold-match dbg_qpp_idx
gold-match dbg_qpp_rdata
gold-match dbg_qpp_wdata
gold-match dbg_qpp_we
gold-match dbg_rdata
gold-match dbg_reg
gold-match ex1_adv
gold-match ex2_commit
gold-match fb
gold-match fb_ready
gold-match fb_valid
gold-match flush
gold-match halt_cause
gold-match halt_pc
gold-match halted
gold-match ld_tags
gold-match loop_commit
gold-match loop_count
gold-match loop_eval
gold-match loop_sync
gold-match ls_ex2
gold-match ls_hold
gold-match ls_issue
gold-match ls_stall
gold-match ls_sync
gold-match ls_wb
gold-match redirect
gold-match redirect_halt
gold-match redirect_pc
gold-match rst
gold-match run_ctl
gold-match s_issue
gold-match s_result
gold-match trace
gold-match trap_req
gold-match trap_sts
gold-match v0_issue
gold-match v0_result
gold-match v1_issue
gold-match v1_result
gold-match u_operands.p_held_q
gold-match u_operands.p_last_q
gold-match u_operands.s_held_q
gold-match u_operands.s_last_q
gold-match u_operands.u_prf.regs
gold-match u_operands.u_srf.regs
gold-match u_operands.u_vrf.regs
gold-match u_operands.v_held_q
gold-match u_operands.v_last_q
gold-match u_pipe.cycle_q
gold-match u_pipe.dbg_copy_q
gold-match u_pipe.dbg_rdata
gold-match u_pipe.ex1_q
gold-match u_pipe.ex1_wait_q
gold-match u_pipe.ex2_q
gold-match u_pipe.ex2_v0_lane_q
gold-match u_pipe.ex2_v1_lane_q
gold-match u_pipe.keep_data_q
gold-match u_pipe.keep_hi_data_q
gold-match u_pipe.keep_mask_q
gold-match u_pipe.keep_pair_hit_q
gold-match u_pipe.keep_pair_q
gold-match u_pipe.keep_read_q
gold-match u_pipe.keep_valid_q
gold-match u_pipe.sticky_q
gold-match u_pipe.u_commit.arch_pc_q
gold-match u_pipe.u_commit.first_q
gold-match u_pipe.u_commit.first_resume_q
gold-match u_pipe.u_commit.halt_cause_q
gold-match u_pipe.u_commit.halt_pc_q
gold-match u_pipe.u_commit.halt_pend_q
gold-match u_pipe.u_commit.init_q
gold-match u_pipe.u_commit.pend_cause_q
gold-match u_pipe.u_commit.state_q
gold-match u_pipe.u_commit.step_mode_q
gold-match u_pipe.u_commit.sync_pend_q

[collect *]
group clk
group count_final
group count_reg
group count_value
group dbg_qpp_idx
group dbg_qpp_rdata
group dbg_qpp_wdata
group dbg_qpp_we
group dbg_rdata
group dbg_reg
group ex1_adv
group ex2_commit
group fb
group fb_ready
group fb_valid
group flush
group halt_cause
group halt_pc
group halted
group ld_tags
group loop_commit
group loop_count
group loop_eval
group loop_sync
group ls_ex2
group ls_hold
group ls_issue
group ls_stall
group ls_sync
group ls_wb
group redirect
group redirect_halt
group redirect_pc
group rst
group run_ctl
group s_issue
group s_result
group trace
group trap_req
group trap_sts
group v0_issue
group v0_result
group v1_issue
group v1_result
group u_operands.p_held_q
group u_operands.p_last_q
group u_operands.s_held_q
group u_operands.s_last_q
group u_operands.u_prf.regs
group u_operands.u_srf.regs
group u_operands.u_vrf.regs
group u_operands.v_held_q
group u_operands.v_last_q
group u_pipe.cycle_q
group u_pipe.dbg_copy_q
group u_pipe.dbg_rdata
group u_pipe.ex1_q
group u_pipe.ex1_wait_q
group u_pipe.ex2_q
group u_pipe.ex2_v0_lane_q
group u_pipe.ex2_v1_lane_q
group u_pipe.keep_data_q
group u_pipe.keep_hi_data_q
group u_pipe.keep_mask_q
group u_pipe.keep_pair_hit_q
group u_pipe.keep_pair_q
group u_pipe.keep_read_q
group u_pipe.keep_valid_q
group u_pipe.sticky_q
group u_pipe.u_commit.arch_pc_q
group u_pipe.u_commit.first_q
group u_pipe.u_commit.first_resume_q
group u_pipe.u_commit.halt_cause_q
group u_pipe.u_commit.halt_pc_q
group u_pipe.u_commit.halt_pend_q
group u_pipe.u_commit.init_q
group u_pipe.u_commit.pend_cause_q
group u_pipe.u_commit.state_q
group u_pipe.u_commit.step_mode_q
group u_pipe.u_commit.sync_pend_q

[strategy abc]
use sby
engine abc pdr
depth 2
timeout 6000
