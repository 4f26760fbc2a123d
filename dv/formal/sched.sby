[tasks]
terms
terms_coherent
terms_three
reach_skip
reach_stop

[options]
mode prove
timeout 300
terms: depth 20
terms_coherent: depth 20
terms_three: depth 20
reach_skip: expect fail
reach_skip: vcd off
reach_stop: expect fail
reach_stop: vcd off

[engines]
terms: smtbmc yices
terms_coherent: smtbmc yices
terms_three: smtbmc yices
reach_skip: abc pdr
reach_stop: abc pdr

[script]
terms: read_slang -I . dgn_acq_sched.v dgn_acq_peaks.v dgn_acq_sched_formal.sv --top dgn_acq_sched_formal
terms_coherent: read_slang -I . dgn_acq_sched.v dgn_acq_peaks.v dgn_acq_sched_formal.sv --top dgn_acq_sched_formal -G COHERENT=2 -G MODE=1
terms_three: read_slang -I . dgn_acq_sched.v dgn_acq_peaks.v dgn_acq_sched_formal.sv --top dgn_acq_sched_formal -G TERMS=3
reach_skip: read_slang -I . -D SCHED_REACH -D SCHED_REACH_SKIP dgn_acq_sched.v dgn_acq_peaks.v dgn_acq_sched_formal.sv --top dgn_acq_sched_formal
reach_stop: read_slang -I . -D SCHED_REACH dgn_acq_sched.v dgn_acq_peaks.v dgn_acq_sched_formal.sv --top dgn_acq_sched_formal
cutpoint dgn_acq_sched_formal/u_sched.count_reg dgn_acq_sched_formal/u_sched.period_open dgn_acq_sched_formal/u_peaks.divide_reg
prep -top dgn_acq_sched_formal

[files]
../../rtl/dgn_defs.vh
../../rtl/dgn_acq_sched.v
../../rtl/dgn_acq_peaks.v
dgn_acq_sched_formal.sv
