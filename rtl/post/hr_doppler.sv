// Doppler engine

module hr_doppler
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned TX_MAX = 12,
    parameter int unsigned CORNER_HALF_BYTES = 262144
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic                           abort_active,
    // The descriptor carries every frame field, and only the Doppler ones are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t                          desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [AxiAddrWidth-1:12] cube_base,
    input  logic       [     TagWidth-1:0] cube_tag,
    input  logic       [AxiAddrWidth-1:12] spare_base,
    input  logic       [      NumTags-1:0] tag_readable,
    output logic                           busy,
    output logic                           frame_done,
    output logic                           frag_read_enable,
    output logic       [   ChirpWidth-1:0] frag_read_chirp,
    input  logic       [      NumMmic-1:0] frag_read_bits,
    input  logic                           table_req_valid,
    output logic                           table_req_ready,
    input  table_req_t                     table_req,
    output logic                           table_rsp_valid,
    output logic       [ ApbDataWidth-1:0] table_rsp_data,
    output logic                           rd_cmd_valid,
    input  logic                           rd_cmd_ready,
    output rd_cmd_t                        rd_cmd,
    input  logic                           rd_beat_valid,
    output logic                           rd_beat_ready,
    input  rd_beat_t                       rd_beat,
    output logic                           wr_cmd_valid,
    input  logic                           wr_cmd_ready,
    output wr_cmd_t                        wr_cmd,
    output logic                           wr_beat_valid,
    input  logic                           wr_beat_ready,
    output wr_beat_t                       wr_beat,
    output logic                           tag_close_valid,
    output logic       [     TagWidth-1:0] tag_close_tag,
    output logic                           map_wr_valid,
    output map_wr_t                        map_wr,
    output logic                           map_clamp_event,
    output logic                           group_done_valid,
    output logic       [   GroupWidth-1:0] group_done_group,
    output logic       [              5:0] sat_event_count
);

  localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX);
  localparam int unsigned SlotWidth = Log2DopplerMax - 3;
  localparam int unsigned SlotCountWidth = SlotWidth + 1;
  localparam int unsigned BufferDepth = 4 * DOPPLER_LEN_MAX;
  localparam int unsigned BufferAddrWidth = Log2DopplerMax + 2;
  localparam int unsigned CornerDepth = CORNER_HALF_BYTES / 64;
  localparam int unsigned CornerAddrWidth = $clog2(CornerDepth);
  localparam int unsigned TableSize = 16;

  // Build sizes within the shared package widths
  if (TX_MAX > TxMax || DOPPLER_LEN_MAX > DopplerLenMax || DOPPLER_LEN_MAX < 16) begin : g_size_check
    $error("hr_doppler: build maxima outside the package limits");
  end
  if (CORNER_HALF_BYTES < 512 * DOPPLER_LEN_MAX) begin : g_corner_check
    $error("hr_doppler: a corner-turn half must hold eight channels at the largest D");
  end

  typedef enum logic [1:0] {
    FrameIdle  = 2'd0,
    FrameSetup = 2'd1,
    FrameWait  = 2'd2,
    FrameRun   = 2'd3
  } frame_state_e;

  // Octets per output block, G / 8, indexed by T and log2 D
  // G is the largest multiple of 8 that divides V = 16 T and fits one half at 16 D G 4 bytes.
  typedef logic [TableSize-1:0][TableSize-1:0][OctetWidth-1:0] octet_table_t;

  function automatic octet_table_t build_octet_table();
    octet_table_t table_value;
    table_value = '0;
    for (int tx = 1; tx <= int'(TX_MAX); tx++) begin
      for (int log2_doppler = 4; log2_doppler <= int'(Log2DopplerMax); log2_doppler++) begin
        int capacity;
        logic [OctetWidth-1:0] best;
        capacity = int'(CORNER_HALF_BYTES) / (64 << log2_doppler);
        best = '0;
        for (int octets = 1; octets <= 2 * tx; octets++) begin
          if ((2 * tx) % octets == 0 && 8 * octets <= capacity) begin
            best = OctetWidth'(octets);
          end
        end
        table_value[tx][log2_doppler] = best;
      end
    end
    return table_value;
  endfunction

  localparam octet_table_t OctetTable = build_octet_table();

  // Frame control
  frame_state_e                         frame_state_q;
  logic                                 reader_rd_cmd_valid;
  logic                                 reader_rd_beat_ready;
  logic                                 accumulate_map_wr_valid;
  logic                                 accumulate_map_clamp_event;
  logic                                 accumulate_group_done_valid;
  logic                                 fence_busy;
  logic                                 run_start;
  logic                                 map_done_q;
  logic                                 frame_done_q;
  logic           [   Log2LenWidth-1:0] cfg_log2_doppler_q;
  logic           [        TxWidth-1:0] cfg_tx_count_q;
  logic           [GroupCountWidth-1:0] cfg_groups_q;
  logic           [  VirtChanWidth-1:0] cfg_last_channel_q;
  logic           [GroupCountWidth-1:0] cfg_last_group_q;
  logic           [     OctetWidth-1:0] cfg_last_octet_q;
  logic                                 cfg_merged_q;
  logic           [      SlotWidth-1:0] cfg_slot_mask_q;
  logic           [ Log2DopplerMax-1:0] cfg_scale_q;
  logic           [                3:0] cfg_shift_q;
  logic           [                4:0] cfg_map_shift_q;
  logic                                 cfg_bank_q;
  logic           [  AxiAddrWidth-1:12] cfg_cube_base_q;
  logic           [  AxiAddrWidth-1:12] cfg_spare_base_q;
  logic           [       TagWidth-1:0] cfg_cube_tag_q;
  logic           [     OctetWidth-1:0] octets;

  // Input corner turn
  logic           [ SlotCountWidth-1:0] reader_feeder_filled_count;
  logic           [ SlotCountWidth-1:0] feeder_reader_freed_count;
  logic           [GroupCountWidth-1:0] reader_writer_groups_done;
  logic                                 buffer_write_enable;
  logic           [BufferAddrWidth-1:0] buffer_write_address;
  logic           [   AxiDataWidth-1:0] buffer_write_data;
  logic                                 buffer_read_enable;
  logic           [BufferAddrWidth-1:0] buffer_read_address;
  logic           [   AxiDataWidth-1:0] buffer_read_data;

  // Window and FFT paths
  logic                                 window_feeder_blocked;
  logic                                 window_read_enable;
  logic           [   DopplerWidth-1:0] window_read_index;
  logic                                 window_read_hold;
  logic           [    SampleWidth-1:0] window_feeder_value;
  logic                                 feed_valid;
  logic                                 feed_ready;
  feed_t                                feed_data;
  logic                                 pipe_enable;
  logic                                 fft_valid;
  logic                                 fft_first;
  logic                                 fft_last;
  logic           [ Log2DopplerMax-1:0] fft_bin;
  cplx24_t        [      PathCount-1:0] fft_data;
  transform_tag_t                       fft_tag;
  logic           [                4:0] fft_sat_count;

  // Output corner turn and writer
  logic                                 convert_valid;
  convert_t                             convert_data;
  logic                                 corner_stall;
  logic           [                1:0] corner_writer_full;
  block_info_t    [                1:0] corner_writer_info;
  logic                                 writer_read_enable;
  logic                                 writer_read_half;
  logic                                 writer_read_path;
  logic           [CornerAddrWidth-1:0] writer_read_address;
  logic           [   AxiDataWidth-1:0] writer_read_data;
  logic                                 writer_release_valid;
  logic                                 writer_release_half;
  logic                                 writer_done;
  logic                                 writer_fence_cmd_valid;
  logic                                 fence_writer_cmd_ready;
  wr_cmd_t                              writer_fence_cmd;
  logic                                 writer_fence_beat_valid;
  logic                                 fence_writer_beat_ready;
  wr_beat_t                             writer_fence_beat;
  logic                                 writer_tag_close_valid;
  logic           [       TagWidth-1:0] writer_tag_close_tag;

  // Register the abort
  // The sequencer drives this input a cycle ahead, so the flop is high in the cycles of its abort.
  logic                                 abort_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_active_q <= 1'b0;
    end else begin
      abort_active_q <= abort_active;
    end
  end

  // Latch the frame and wait for a readable buffer
  assign octets = OctetTable[cfg_tx_count_q][cfg_log2_doppler_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_state_q <= FrameIdle;
      map_done_q    <= 1'b0;
      frame_done_q  <= 1'b0;
    end else if (abort_active_q) begin
      frame_state_q <= FrameIdle;
      map_done_q    <= 1'b0;
      frame_done_q  <= 1'b0;
    end else begin
      frame_done_q <= 1'b0;
      case (frame_state_q)
        FrameIdle: begin
          if (start) begin
            frame_state_q <= FrameSetup;
          end
        end
        FrameSetup: begin
          frame_state_q <= FrameWait;
        end
        FrameWait: begin
          map_done_q <= 1'b0;
          if (tag_readable[cfg_cube_tag_q]) begin
            frame_state_q <= FrameRun;
          end
        end
        default: begin
          if (group_done_valid && GroupCountWidth'(group_done_group) == cfg_last_group_q) begin
            map_done_q <= 1'b1;
          end
          if (map_done_q && writer_done && !fence_busy) begin
            frame_state_q <= FrameIdle;
            frame_done_q  <= 1'b1;
          end
        end
      endcase
    end
  end

  assign run_start = frame_state_q == FrameWait && tag_readable[cfg_cube_tag_q];
  assign busy = frame_state_q != FrameIdle || fence_busy;
  assign frame_done = frame_done_q;

  // Request nothing, take every beat and tell CFAR nothing while an abort runs
  assign rd_cmd_valid = reader_rd_cmd_valid && !abort_active_q;
  assign rd_beat_ready = reader_rd_beat_ready || abort_active_q;
  assign map_wr_valid = accumulate_map_wr_valid && !abort_active_q;
  assign map_clamp_event = accumulate_map_clamp_event && !abort_active_q;
  assign group_done_valid = accumulate_group_done_valid && !abort_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_log2_doppler_q <= '0;
      cfg_tx_count_q     <= '0;
      cfg_groups_q       <= '0;
      cfg_scale_q        <= '0;
      cfg_shift_q        <= '0;
      cfg_map_shift_q    <= '0;
      cfg_bank_q         <= 1'b0;
      cfg_cube_base_q    <= '0;
      cfg_spare_base_q   <= '0;
      cfg_cube_tag_q     <= '0;
      cfg_last_channel_q <= '0;
      cfg_last_group_q   <= '0;
      cfg_last_octet_q   <= '0;
      cfg_merged_q       <= 1'b0;
      cfg_slot_mask_q    <= '0;
    end else begin
      if (frame_state_q == FrameIdle && start) begin
        cfg_log2_doppler_q <= desc.log2_doppler;
        cfg_tx_count_q     <= desc.tx_count;
        cfg_groups_q       <= GroupCountWidth'(desc.kept_bins[KeptWidth-1:4]);
        cfg_scale_q        <= desc.doppler_scale[Log2DopplerMax-1:0];
        cfg_shift_q        <= desc.doppler_shift;
        cfg_map_shift_q    <= desc.map_shift;
        cfg_bank_q         <= desc.bank_doppler_window;
        cfg_cube_base_q    <= cube_base;
        cfg_spare_base_q   <= spare_base;
        cfg_cube_tag_q     <= cube_tag;
      end

      // Derive the group sizes once per frame
      if (frame_state_q == FrameSetup) begin
        cfg_last_channel_q <= VirtChanWidth'({cfg_tx_count_q, 4'b0} - 1'b1);
        cfg_last_group_q <= cfg_groups_q - 1'b1;
        cfg_last_octet_q <= octets - 1'b1;
        cfg_merged_q <= 32'(octets) == 2 * 32'(cfg_tx_count_q);
        cfg_slot_mask_q    <= SlotWidth'((1 << (Log2LenWidth'(Log2DopplerMax + 1) -
                                                cfg_log2_doppler_q)) - 1);
      end
    end
  end

  // Read tiles into the input corner turn
  hr_doppler_reader #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX)
  ) u_reader (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .clear                     (abort_active_q),
      .run_start                 (run_start),
      .cfg_log2_doppler          (cfg_log2_doppler_q),
      .cfg_tx_count              (cfg_tx_count_q),
      .cfg_last_channel          (cfg_last_channel_q),
      .cfg_last_group            (cfg_last_group_q),
      .cfg_slot_mask             (cfg_slot_mask_q),
      .cfg_cube_base             (cfg_cube_base_q),
      .feeder_reader_freed_count (feeder_reader_freed_count),
      .rd_cmd_valid              (reader_rd_cmd_valid),
      .rd_cmd_ready              (rd_cmd_ready),
      .rd_cmd                    (rd_cmd),
      .rd_beat_valid             (rd_beat_valid),
      .rd_beat_ready             (reader_rd_beat_ready),
      .rd_beat                   (rd_beat),
      .frag_read_enable          (frag_read_enable),
      .frag_read_chirp           (frag_read_chirp),
      .frag_read_bits            (frag_read_bits),
      .buffer_write_enable       (buffer_write_enable),
      .buffer_write_address      (buffer_write_address),
      .buffer_write_data         (buffer_write_data),
      .reader_feeder_filled_count(reader_feeder_filled_count),
      .reader_writer_groups_done (reader_writer_groups_done)
  );

  hr_ram_1r1w #(
      .WIDTH(AxiDataWidth),
      .DEPTH(BufferDepth)
  ) u_input_buffer (
      .clk          (clk),
      .write_enable (buffer_write_enable),
      .write_address(buffer_write_address),
      .write_data   (buffer_write_data),
      .read_enable  (buffer_read_enable),
      .read_address (buffer_read_address),
      .read_data    (buffer_read_data)
  );

  // Window the columns
  hr_doppler_window u_window (
      .clk                  (clk),
      .rst_n                (rst_n),
      .table_req_valid      (table_req_valid),
      .table_req_ready      (table_req_ready),
      .table_req            (table_req),
      .table_rsp_valid      (table_rsp_valid),
      .table_rsp_data       (table_rsp_data),
      .cfg_bank             (cfg_bank_q),
      .feeder_read_enable   (window_read_enable),
      .feeder_read_index    (window_read_index),
      .feeder_read_hold     (window_read_hold),
      .window_feeder_blocked(window_feeder_blocked),
      .window_feeder_value  (window_feeder_value)
  );

  hr_doppler_feeder #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX)
  ) u_feeder (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .clear                     (abort_active_q),
      .run_start                 (run_start),
      .cfg_log2_doppler          (cfg_log2_doppler_q),
      .cfg_last_channel          (cfg_last_channel_q),
      .cfg_last_group            (cfg_last_group_q),
      .cfg_last_octet            (cfg_last_octet_q),
      .cfg_slot_mask             (cfg_slot_mask_q),
      .reader_feeder_filled_count(reader_feeder_filled_count),
      .feeder_reader_freed_count (feeder_reader_freed_count),
      .buffer_read_enable        (buffer_read_enable),
      .buffer_read_address       (buffer_read_address),
      .buffer_read_data          (buffer_read_data),
      .window_feeder_blocked     (window_feeder_blocked),
      .window_read_enable        (window_read_enable),
      .window_read_index         (window_read_index),
      .window_read_hold          (window_read_hold),
      .window_feeder_value       (window_feeder_value),
      .feed_valid                (feed_valid),
      .feed_ready                (feed_ready),
      .feed_data                 (feed_data)
  );

  // Run both FFT paths, held while the output half drains
  assign pipe_enable = !corner_stall;

  hr_doppler_transform #(
      .LOG2_MAX(Log2DopplerMax)
  ) u_transform (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (abort_active_q),
      .enable          (pipe_enable),
      .cfg_log2_doppler(cfg_log2_doppler_q),
      .cfg_scale       (cfg_scale_q),
      .feed_valid      (feed_valid),
      .feed_ready      (feed_ready),
      .feed_data       (feed_data),
      .fft_valid       (fft_valid),
      .fft_first       (fft_first),
      .fft_last        (fft_last),
      .fft_bin         (fft_bin),
      .fft_data        (fft_data),
      .fft_tag         (fft_tag),
      .fft_sat_count   (fft_sat_count)
  );

  // Convert, square and accumulate
  hr_doppler_accumulate #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX)
  ) u_accumulate (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (abort_active_q),
      .enable          (pipe_enable),
      .cfg_log2_doppler(cfg_log2_doppler_q),
      .cfg_shift       (cfg_shift_q),
      .cfg_map_shift   (cfg_map_shift_q),
      .fft_valid       (fft_valid),
      .fft_first       (fft_first),
      .fft_last        (fft_last),
      .fft_bin         (fft_bin),
      .fft_data        (fft_data),
      .fft_tag         (fft_tag),
      .fft_sat_count   (fft_sat_count),
      .convert_valid   (convert_valid),
      .convert_data    (convert_data),
      .map_wr_valid    (accumulate_map_wr_valid),
      .map_wr          (map_wr),
      .map_clamp_event (accumulate_map_clamp_event),
      .group_done_valid(accumulate_group_done_valid),
      .group_done_group(group_done_group),
      .sat_event_count (sat_event_count)
  );

  // Turn channels into cells and write them out
  hr_doppler_corner_out #(
      .DOPPLER_LEN_MAX  (DOPPLER_LEN_MAX),
      .CORNER_HALF_BYTES(CORNER_HALF_BYTES)
  ) u_corner_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear               (abort_active_q),
      .run_start           (run_start),
      .cfg_log2_doppler    (cfg_log2_doppler_q),
      .enable              (pipe_enable),
      .convert_valid       (convert_valid),
      .convert_data        (convert_data),
      .corner_stall        (corner_stall),
      .corner_writer_full  (corner_writer_full),
      .corner_writer_info  (corner_writer_info),
      .writer_read_enable  (writer_read_enable),
      .writer_read_half    (writer_read_half),
      .writer_read_path    (writer_read_path),
      .writer_read_address (writer_read_address),
      .writer_read_data    (writer_read_data),
      .writer_release_valid(writer_release_valid),
      .writer_release_half (writer_release_half)
  );

  hr_doppler_writer #(
      .DOPPLER_LEN_MAX  (DOPPLER_LEN_MAX),
      .CORNER_HALF_BYTES(CORNER_HALF_BYTES)
  ) u_writer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .clear                    (abort_active_q),
      .run_start                (run_start),
      .cfg_log2_doppler         (cfg_log2_doppler_q),
      .cfg_tx_count             (cfg_tx_count_q),
      .cfg_last_octet           (cfg_last_octet_q),
      .cfg_merged               (cfg_merged_q),
      .cfg_last_group           (cfg_last_group_q),
      .cfg_cube_base            (cfg_cube_base_q),
      .cfg_spare_base           (cfg_spare_base_q),
      .reader_writer_groups_done(reader_writer_groups_done),
      .corner_writer_full       (corner_writer_full),
      .corner_writer_info       (corner_writer_info),
      .writer_read_enable       (writer_read_enable),
      .writer_read_half         (writer_read_half),
      .writer_read_path         (writer_read_path),
      .writer_read_address      (writer_read_address),
      .writer_read_data         (writer_read_data),
      .writer_release_valid     (writer_release_valid),
      .writer_release_half      (writer_release_half),
      .wr_cmd_valid             (writer_fence_cmd_valid),
      .wr_cmd_ready             (fence_writer_cmd_ready),
      .wr_cmd                   (writer_fence_cmd),
      .wr_beat_valid            (writer_fence_beat_valid),
      .wr_beat_ready            (fence_writer_beat_ready),
      .wr_beat                  (writer_fence_beat),
      .tag_close_valid          (writer_tag_close_valid),
      .tag_close_tag            (writer_tag_close_tag),
      .writer_done              (writer_done)
  );

  // Finish a caught burst with zero beats while an abort runs
  hr_write_fence u_fence (
      .clk            (clk),
      .rst_n          (rst_n),
      .abort_active   (abort_active_q),
      .in_cmd_valid   (writer_fence_cmd_valid),
      .in_cmd_ready   (fence_writer_cmd_ready),
      .in_cmd         (writer_fence_cmd),
      .in_beat_valid  (writer_fence_beat_valid),
      .in_beat_ready  (fence_writer_beat_ready),
      .in_beat        (writer_fence_beat),
      .in_close_valid (writer_tag_close_valid),
      .in_close_tag   (writer_tag_close_tag),
      .wr_cmd_valid   (wr_cmd_valid),
      .wr_cmd_ready   (wr_cmd_ready),
      .wr_cmd         (wr_cmd),
      .wr_beat_valid  (wr_beat_valid),
      .wr_beat_ready  (wr_beat_ready),
      .wr_beat        (wr_beat),
      .tag_close_valid(tag_close_valid),
      .tag_close_tag  (tag_close_tag),
      .busy           (fence_busy)
  );


endmodule
