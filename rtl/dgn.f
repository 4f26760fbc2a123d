+incdir+rtl
rtl/dgn_sync.v
rtl/dgn_reset_sync.v
rtl/dgn_ram_1p.v
rtl/dgn_ram_1r1w.v
rtl/dgn_sample_fifo.v
rtl/dgn_blanker.v
rtl/dgn_histogram.v
rtl/dgn_sample_front.v
rtl/dgn_code_gen.v
rtl/dgn_lane_command.v
rtl/dgn_lane_pipe.v
rtl/dgn_lane_reader.v
rtl/dgn_lane.v
rtl/dgn_seq_host.v
rtl/dgn_seq_multiplier.v
rtl/dgn_seq_words.v
rtl/dgn_seq_flow.v
rtl/dgn_seq_result.v
rtl/dgn_seq_dump.v
rtl/dgn_seq_proc.v
rtl/dgn_chan_seq.v
rtl/dgn_multiplier.v
rtl/dgn_cordic.v
rtl/dgn_loop_log_table.v
rtl/dgn_loop_regs.v
rtl/dgn_loop_accumulator.v
rtl/dgn_loop_carry_select.v
rtl/dgn_loop_block_adder.v
rtl/dgn_loop_receive.v
rtl/dgn_loop_steps.v
rtl/dgn_loop_control.v
rtl/dgn_loop_datapath.v
rtl/dgn_loop_proc.v
rtl/dgn_acq_capture.v
rtl/dgn_acq_replay.v
rtl/dgn_acq_taps.v
rtl/dgn_acq_drain.v
rtl/dgn_acq_core.v
rtl/dgn_acq_sched.v
rtl/dgn_acq_peaks.v
rtl/dgn_acq_job_check.v
rtl/dgn_acq_jobs.v
rtl/dgn_acq_engine.v
rtl/dgn_apb_regs.v
rtl/dgn_irq.v
rtl/dgn_meas_latch.v
rtl/dgn_record_arbiter.v
rtl/dgn_out_fifo.v
rtl/dgn_host_port.v
rtl/dgn_top.v
