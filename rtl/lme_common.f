rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeregfile_128x64.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_32x46.sv
rtl/lme_ram_pkg.sv
rtl/lme_prio_enc.sv
rtl/lme_sweep.sv
rtl/lme_rr_arb.sv
rtl/lme_fifo.sv
rtl/lme_ram_sp.sv
rtl/lme_ram_pdp.sv
rtl/lme_ram_1r1w.sv
rtl/lme_fifo_sram.sv
rtl/lme_div_pkg.sv
rtl/lme_div.sv
rtl/lme_crc64_pkg.sv
rtl/lme_crc64.sv
rtl/lme_crc64_zeros.sv
