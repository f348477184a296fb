rtl/common/hr_pkg.sv
rtl/common/hr_reset_sync.sv
rtl/common/hr_ram_sp.sv
rtl/common/hr_ram_1r1w.sv
rtl/common/hr_fifo_flops.sv
rtl/common/hr_fifo_ram.sv
rtl/common/hr_fifo.sv
rtl/common/hr_skid.sv
rtl/common/hr_round_sat.sv
rtl/common/hr_crc32_128.sv
rtl/common/hr_log2.sv
rtl/common/hr_div_pipe.sv
rtl/common/hr_cmul3.sv
rtl/common/hr_twiddle_rom.sv
rtl/common/hr_fft_twiddle.sv
rtl/common/hr_fft_delay.sv
rtl/common/hr_fft_stage.sv
rtl/common/hr_fft_sdf.sv
