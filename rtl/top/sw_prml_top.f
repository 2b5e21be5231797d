+incdir+rtl/include
rtl/pkg/sw_pkg.sv
rtl/regs/sw_regs_counter.sv
rtl/regs/sw_regs.sv
rtl/output/sw_out_fifo.sv
rtl/front_end/sw_fe_round_sat.sv
rtl/front_end/sw_fe_gain.sv
rtl/front_end/sw_fe_decim.sv
rtl/front_end/sw_fe_fir.sv
rtl/front_end/sw_front_end.sv
rtl/interp/sw_interp_period.sv
rtl/interp/sw_interp_nco.sv
rtl/interp/sw_interp_farrow.sv
rtl/interp/sw_interp_compactor.sv
rtl/interp/sw_interp.sv
rtl/detect/sw_detect_pkg.sv
rtl/common/sw_word_delay.sv
rtl/detect/sw_detect_slicer.sv
rtl/detect/sw_detect_runs.sv
rtl/detect/sw_detect.sv
rtl/timing/sw_tl_pkg.sv
rtl/timing/sw_tl_detector.sv
rtl/timing/sw_tl_lock_fsm.sv
rtl/timing/sw_tl_verdict_queue.sv
rtl/timing/sw_tl_filter.sv
rtl/timing/sw_timing_loop.sv
rtl/framer/sw_framer_pkg.sv
rtl/common/sw_cfg_shadow.sv
rtl/common/sw_flop_fifo.sv
rtl/framer/sw_framer_copies.sv
rtl/framer/sw_framer_corr.sv
rtl/framer/sw_framer_ctrl.sv
rtl/framer/sw_framer_verdict.sv
rtl/framer/sw_framer_mark.sv
rtl/framer/sw_framer_packer.sv
rtl/framer/sw_framer.sv
rtl/asym/sw_asym_pkg.sv
rtl/asym/sw_asym_reinit.sv
rtl/asym/sw_asym_baseline.sv
rtl/asym/sw_asym_limit.sv
rtl/asym/sw_asym.sv
rtl/adeq/sw_adeq_pkg.sv
rtl/adeq/sw_adeq_fir.sv
rtl/adeq/sw_adeq_error.sv
rtl/adeq/sw_adeq_update.sv
rtl/adeq/sw_adeq.sv
rtl/viterbi/sw_vit_pkg.sv
rtl/viterbi/sw_vit_branch.sv
rtl/viterbi/sw_vit_merge.sv
rtl/viterbi/sw_vit_acs.sv
rtl/viterbi/sw_vit_readout.sv
rtl/viterbi/sw_vit_levels.sv
rtl/viterbi/sw_vit_reinit.sv
rtl/viterbi/sw_viterbi.sv
rtl/top/sw_detect_select.sv
rtl/lqc/sw_lqc_pkg.sv
rtl/lqc/sw_lqc_window.sv
rtl/lqc/sw_lqc_judge.sv
rtl/lqc/sw_lqc.sv
rtl/defect/sw_defect_pkg.sv
rtl/defect/sw_defect_env.sv
rtl/defect/sw_defect_mark.sv
rtl/defect/sw_defect.sv
rtl/common/sw_sp_ram_model.sv
rtl/common/sw_sp_ram.sv
rtl/qmon/sw_qmon_pkg.sv
rtl/qmon/sw_qmon_regs.sv
rtl/qmon/sw_qmon_average.sv
rtl/qmon/sw_qmon_runs.sv
rtl/qmon/sw_qmon_capture.sv
rtl/qmon/sw_qmon.sv
rtl/common/sw_reset_sync.sv
rtl/top/sw_prml_top.sv
