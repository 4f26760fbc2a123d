[tasks]
latest

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -I . dgn_sync.v dgn_ram_1p.v dgn_ram_1r1w.v dgn_code_gen.v dgn_acq_capture.v dgn_acq_replay.v dgn_acq_taps.v dgn_acq_drain.v dgn_acq_core.v fakeram7_2048x39.v fakeram7_256x256.v fakeram7_64x256.v fakeram7_256x34.v fakeram7_256x32.v fakeram7_128x64.v fakeram7_64x28.v fakeram7_64x25.v fakeram7_64x21.v fakeregfile_32x46.v fakeregfile_64x64.v fakeregfile_128x64.v dgn_acq_core_formal.sv --top dgn_acq_core_formal
prep -top dgn_acq_core_formal

[files]
../../rtl/dgn_defs.vh
../../rtl/dgn_ram_tiles.vh
../../rtl/dgn_sync.v
../../rtl/dgn_ram_1p.v
../../rtl/dgn_ram_1r1w.v
../../rtl/dgn_code_gen.v
../../rtl/dgn_acq_capture.v
../../rtl/dgn_acq_replay.v
../../rtl/dgn_acq_taps.v
../../rtl/dgn_acq_drain.v
../../rtl/dgn_acq_core.v
../../rtl/macros/fakeram7_2048x39.v
../../rtl/macros/fakeram7_256x256.v
../../rtl/macros/fakeram7_64x256.v
../../rtl/macros/fakeram7_256x34.v
../../rtl/macros/fakeram7_256x32.v
../../rtl/macros/fakeram7_128x64.v
../../rtl/macros/fakeram7_64x28.v
../../rtl/macros/fakeram7_64x25.v
../../rtl/macros/fakeram7_64x21.v
../../rtl/macros/fakeregfile_32x46.v
../../rtl/macros/fakeregfile_64x64.v
../../rtl/macros/fakeregfile_128x64.v
dgn_acq_core_formal.sv
