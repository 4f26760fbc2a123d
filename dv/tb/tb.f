dv/tb/dgn_tb_pkg.sv
+incdir+rtl
-f rtl/macros.f
-f rtl/dgn.f
dv/checkers/dgn_acq_engine_checker.sv
dv/checkers/dgn_acq_peaks_checker.sv
dv/checkers/dgn_acq_jobs_checker.sv
dv/checkers/dgn_acq_sched_checker.sv
dv/checkers/dgn_acq_terms_checker.sv
dv/checkers/dgn_chan_seq_checker.sv
dv/checkers/dgn_host_port_checker.sv
dv/checkers/dgn_lane_checker.sv
dv/checkers/dgn_lane_phase_checker.sv
dv/checkers/dgn_loop_proc_checker.sv
dv/checkers/dgn_ram_1p_checker.sv
dv/checkers/dgn_ram_1r1w_checker.sv
dv/checkers/dgn_sample_front_checker.sv
dv/checkers/dgn_top_checker.sv
dv/tb/dgn_tb.sv
