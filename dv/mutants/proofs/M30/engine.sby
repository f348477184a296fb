# Corner turn rule that the M30 miter assumes, proved for the whole engine
# Run it by hand in build/mutants/M30 after python3 scripts/mutants.py run M30.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G DOPPLER_LEN_MAX=16 -G TX_MAX=2 -G CORNER_HALF_BYTES=8192 gate/rtl/common/hr_pkg.sv gate/rtl/common/hr_ram_sp.sv gate/rtl/common/hr_ram_1r1w.sv gate/rtl/common/hr_ram_1r1w_mask.sv gate/rtl/common/hr_ram_1r1w_packed.sv gate/rtl/common/hr_fifo_flops.sv gate/rtl/common/hr_fifo_ram.sv gate/rtl/common/hr_fifo.sv gate/rtl/common/hr_skid.sv gate/rtl/common/hr_round_sat.sv gate/rtl/common/hr_log2.sv gate/rtl/common/hr_prefix_adder.sv gate/rtl/common/hr_mul_csa.sv gate/rtl/common/hr_mul_tree.sv gate/rtl/common/hr_cmul3.sv gate/rtl/common/hr_twiddle_rom.sv gate/rtl/common/hr_twiddle_terms_rom.sv gate/rtl/common/hr_fft_twiddle.sv gate/rtl/common/hr_fft_delay.sv gate/rtl/common/hr_fft_transform_count.sv gate/rtl/common/hr_fft_stage.sv gate/rtl/common/hr_fft_sdf.sv gate/rtl/post/hr_write_fence.sv gate/rtl/post/hr_doppler_pkg.sv gate/rtl/post/hr_doppler_reader.sv gate/rtl/post/hr_doppler_window.sv gate/rtl/post/hr_doppler_feeder.sv gate/rtl/post/hr_doppler_transform.sv gate/rtl/post/hr_doppler_accumulate.sv gate/rtl/post/hr_doppler_corner_out.sv gate/rtl/post/hr_doppler_writer.sv gate/rtl/post/hr_doppler.sv engine.sv --top hr_doppler --blackboxed-module hr_ram_sp --blackboxed-module hr_ram_1r1w --blackboxed-module hr_ram_1r1w_packed --blackboxed-module hr_twiddle_rom --blackboxed-module hr_twiddle_terms_rom --blackboxed-module hr_mul_tree --blackboxed-module hr_round_sat --blackboxed-module hr_log2
hierarchy -top hr_doppler
cutpoint -blackbox
prep -flatten -top hr_doppler
opt_clean
memory_map
opt -full
techmap
opt -fast
setundef -anyseq

[files]
gate
engine.sv
