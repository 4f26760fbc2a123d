+incdir+rtl
rtl/dgn_code_gen.v
rtl/dgn_ram_1p.v
rtl/dgn_ram_1r1w.v
rtl/dgn_acq_capture.v
rtl/dgn_acq_replay.v
rtl/dgn_acq_taps.v
rtl/dgn_acq_drain.v
rtl/dgn_acq_core.v
rtl/dgn_acq_jobs.v
rtl/dgn_acq_sched.v
rtl/dgn_acq_peaks.v
rtl/dgn_acq_engine.v
