-Irtl
rtl/dgn_acq_core.v
rtl/dgn_acq_job_check.v
rtl/dgn_acq_jobs.v
rtl/dgn_acq_sched.v
rtl/dgn_acq_peaks.v
rtl/dgn_acq_engine.v
rtl/dgn_acq_capture.v
rtl/dgn_acq_replay.v
rtl/dgn_acq_taps.v
rtl/dgn_acq_drain.v
rtl/dgn_code_gen.v
rtl/dgn_ram_1p.v
rtl/dgn_ram_1r1w.v
-f rtl/macros.f
dv/checkers/dgn_acq_engine_checker.sv
dv/checkers/dgn_acq_peaks_checker.sv
dv/checkers/dgn_acq_sched_checker.sv
dv/checkers/dgn_acq_jobs_checker.sv
dv/checkers/dgn_acq_terms_checker.sv
dv/checkers/dgn_ram_1r1w_checker.sv
dv/checkers/dgn_ram_1p_checker.sv
dv/unit/engine/dgn_acq_engine_tb.sv
