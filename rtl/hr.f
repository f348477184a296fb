rtl/common/hr_pkg.sv
rtl/common/hr_reset_sync.sv
rtl/common/hr_ram_sp.sv
rtl/common/hr_ram_1r1w.sv
rtl/common/hr_ram_1r1w_mask.sv
rtl/common/hr_ram_1r1w_packed.sv
rtl/common/hr_fifo_flops.sv
rtl/common/hr_fifo_ram.sv
rtl/common/hr_fifo.sv
rtl/common/hr_skid.sv
rtl/common/hr_round_sat.sv
rtl/common/hr_crc32_128.sv
rtl/common/hr_log2.sv
rtl/common/hr_div_pipe.sv
rtl/common/hr_prefix_adder.sv
rtl/common/hr_csa_tree.sv
rtl/common/hr_mul_csa.sv
rtl/common/hr_mul_tree.sv
rtl/common/hr_cmul3.sv
rtl/common/hr_square_csa.sv
rtl/common/hr_twiddle_rom.sv
rtl/common/hr_twiddle_terms_rom.sv
rtl/common/hr_fft_twiddle.sv
rtl/common/hr_fft_delay.sv
rtl/common/hr_fft_transform_count.sv
rtl/common/hr_fft_stage.sv
rtl/common/hr_fft_sdf.sv
rtl/ingest/hr_ingress_header.sv
rtl/ingest/hr_ingress.sv
rtl/ingest/hr_aligner_pkg.sv
rtl/ingest/hr_aligner_port.sv
rtl/ingest/hr_aligner_bank.sv
rtl/ingest/hr_aligner_builder.sv
rtl/ingest/hr_aligner_lane.sv
rtl/ingest/hr_aligner_readout.sv
rtl/ingest/hr_aligner_skew.sv
rtl/ingest/hr_aligner.sv
rtl/ingest/hr_frag_map.sv
rtl/ingest/hr_conditioner_detect.sv
rtl/ingest/hr_conditioner_lane.sv
rtl/ingest/hr_conditioner.sv
rtl/ingest/hr_range_fft_path.sv
rtl/ingest/hr_range_fft.sv
rtl/ingest/hr_cube_writer_raw_pkg.sv
rtl/ingest/hr_cube_writer_raw_lane.sv
rtl/ingest/hr_cube_writer_raw.sv
rtl/ingest/hr_cube_writer_path.sv
rtl/ingest/hr_cube_writer.sv
rtl/post/hr_write_fence.sv
rtl/post/hr_doppler_pkg.sv
rtl/post/hr_doppler_reader.sv
rtl/post/hr_doppler_window.sv
rtl/post/hr_doppler_feeder.sv
rtl/post/hr_doppler_transform.sv
rtl/post/hr_doppler_accumulate.sv
rtl/post/hr_doppler_corner_out.sv
rtl/post/hr_doppler_writer.sv
rtl/post/hr_doppler.sv
rtl/post/hr_cfar_pkg.sv
rtl/post/hr_cfar_map.sv
rtl/post/hr_cfar_reader.sv
rtl/post/hr_cfar_doppler_sum.sv
rtl/post/hr_cfar_rank.sv
rtl/post/hr_cfar_engine.sv
rtl/post/hr_cfar_emit.sv
rtl/post/hr_cfar.sv
rtl/post/hr_angle_pkg.sv
rtl/post/hr_angle_gather.sv
rtl/post/hr_angle_tables.sv
rtl/post/hr_angle_correct.sv
rtl/post/hr_angle_grid.sv
rtl/post/hr_angle_azimuth.sv
rtl/post/hr_angle_profile.sv
rtl/post/hr_angle_search.sv
rtl/post/hr_angle_elevation.sv
rtl/post/hr_angle_record.sv
rtl/post/hr_angle.sv
rtl/post/hr_report_source.sv
rtl/post/hr_report.sv
rtl/top/hr_mem_port_pkg.sv
rtl/top/hr_mem_port_wrr.sv
rtl/top/hr_mem_port_wbuf.sv
rtl/top/hr_mem_port_warb.sv
rtl/top/hr_mem_port_wdata.sv
rtl/top/hr_mem_port_rarb.sv
rtl/top/hr_mem_port_resp.sv
rtl/top/hr_mem_port_tags.sv
rtl/top/hr_mem_port.sv
rtl/top/hr_regs_counters.sv
rtl/top/hr_regs.sv
rtl/top/hr_frame_seq_check.sv
rtl/top/hr_frame_seq.sv
rtl/top/hr_top_events.sv
rtl/top/hr_top.sv
