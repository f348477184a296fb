rtl/sva/hr_stream_chk.sv
rtl/sva/hr_fft_delay_chk.sv
rtl/sva/hr_fft_stage_chk.sv
rtl/sva/hr_fft_sdf_chk.sv
rtl/sva/hr_fft_bind.sv
rtl/sva/hr_fifo_chk.sv
rtl/sva/hr_fifo_ram_chk.sv
rtl/sva/hr_skid_chk.sv
rtl/sva/hr_ram_packed_chk.sv
rtl/sva/hr_common_bind.sv
rtl/sva/hr_ingress_chk.sv
rtl/sva/hr_aligner_chk.sv
rtl/sva/hr_conditioner_chk.sv
rtl/sva/hr_range_fft_chk.sv
rtl/sva/hr_cube_writer_chk.sv
rtl/sva/hr_cube_writer_raw_chk.sv
rtl/sva/hr_cube_writer_raw_lane_chk.sv
rtl/sva/hr_doppler_chk.sv
rtl/sva/hr_doppler_accumulate_chk.sv
rtl/sva/hr_doppler_quiet_chk.sv
rtl/sva/hr_cfar_chk.sv
rtl/sva/hr_angle_chk.sv
rtl/sva/hr_report_chk.sv
rtl/sva/hr_mem_port_chk.sv
rtl/sva/hr_mem_port_wrr_chk.sv
rtl/sva/hr_regs_chk.sv
rtl/sva/hr_frame_seq_chk.sv
rtl/sva/hr_aligner_map_chk.sv
rtl/sva/hr_aligner_lane_chk.sv
rtl/sva/hr_aligner_readout_chk.sv
rtl/sva/hr_aligner_port_chk.sv
rtl/sva/hr_aligner_deadline_chk.sv
rtl/sva/hr_frame_seq_owner_chk.sv
rtl/sva/hr_top_abort_chk.sv
rtl/sva/hr_top_bind.sv
rtl/sva/hr_stream_bind.sv
rtl/sva/hr_frame_seq_cover.sv
rtl/sva/hr_aligner_builder_cover.sv
rtl/sva/hr_mem_port_cover.sv
rtl/sva/hr_report_source_cover.sv
rtl/sva/hr_top_cover.sv
rtl/sva/hr_cover_bind.sv
