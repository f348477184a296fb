// Cube writer path

module hr_cube_writer_path #(
    parameter int unsigned KEPT_BINS_MAX = 512
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    input hr_pkg::ingest_ctx_t [hr_pkg::NumContexts-1:0] ctx_info,

    input  logic               range_in_valid,
    output logic               range_in_ready,
    input  hr_pkg::range_out_t range_in,

    output logic                                        row_cmd_valid,
    input  logic                                        row_cmd_ready,
    output logic                                        row_cmd_end_frame,
    output logic             [hr_pkg::ContextWidth-1:0] row_cmd_ctx,
    output hr_pkg::wr_cmd_t                             row_cmd,
    output logic                                        row_beat_valid,
    input  logic                                        row_beat_ready,
    output hr_pkg::wr_beat_t                            row_beat,

    output logic                            saturation,
    output logic [hr_pkg::ContextWidth-1:0] saturation_ctx,
    output logic                            idle
);

  import hr_pkg::*;

  localparam int unsigned BinsPerBeat = AxiDataWidth / 32;
  localparam int unsigned BeatBinWidth = $clog2(BinsPerBeat);
  localparam int unsigned WordsPerHalf = KEPT_BINS_MAX / BinsPerBeat;
  localparam int unsigned WordWidth = $clog2(WordsPerHalf);
  localparam int unsigned RowWidth = $clog2(KEPT_BINS_MAX / GroupBins);
  localparam int unsigned BufferDepth = 2 * WordsPerHalf;
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCountWidth = $clog2(BeatDepth + 1);
  localparam int unsigned CmdDepth = 4;
  localparam int unsigned RowBytesLog2 = 6;
  localparam int unsigned SlotShift = RowBytesLog2 + $clog2(RxPerMmic * NumMmic);
  localparam int unsigned OffsetWidth = 32;

  // What a filled half holds
  typedef struct packed {
    logic end_frame;
    logic [ContextWidth-1:0] ctx;
    logic [SlotPosWidth-1:0] slot_pos;
    logic [RxWidth-1:0] rx;
    logic [DopplerWidth-1:0] doppler_index;
  } half_meta_t;

  // Row command or end-of-frame entry
  typedef struct packed {
    logic end_frame;
    logic [ContextWidth-1:0] ctx;
    wr_cmd_t cmd;
  } row_cmd_t;

  typedef enum logic [1:0] {
    DrainIdle   = 2'd0,
    DrainOffset = 2'd1,
    DrainBase   = 2'd2,
    DrainRows   = 2'd3
  } drain_state_e;

  // Write side
  logic                                   accept;
  logic                                   write_half_q;
  logic                                   write_open_q;
  logic                                   awake_q;
  logic         [                    1:0] half_free_q;
  logic         [                    1:0] half_full_q;
  half_meta_t                             half_meta_q      [2];
  logic                                   valid_s1;
  // Chirp and first are not needed once an item has its half
  /* verilator lint_off UNUSEDSIGNAL */
  range_out_t                             item_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   half_s1;
  logic                                   valid_s2;
  logic                                   half_s2;
  logic                                   sample_s2;
  logic                                   close_s2;
  logic                                   keep_s2;
  logic                                   sat_s2;
  half_meta_t                             meta_s2;
  logic         [       BeatBinWidth-1:0] beat_bin_s2;
  logic         [          WordWidth-1:0] word_s2;
  iq16_t                                  value_s2;
  iq16_t                                  rounded;
  logic                                   rounded_re_sat;
  logic                                   rounded_im_sat;
  logic                                   keep;

  // Drain side
  drain_state_e                           drain_state_q;
  logic                                   read_half_q;
  half_meta_t                             drain_meta;
  // Only the sizes, base and tag of the context are used here
  /* verilator lint_off UNUSEDSIGNAL */
  ingest_ctx_t                            drain_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [           RowWidth-1:0] row_q;
  logic         [           RowWidth-1:0] last_row_q;
  logic                                   beat_q;
  logic         [        OffsetWidth-1:0] channel_offset_q;
  logic         [        OffsetWidth-1:0] slot_size_q;
  logic         [       AxiAddrWidth-1:0] row_address_q;
  logic                                   credit;
  logic                                   read_issue;
  logic                                   row_done;
  logic                                   eof_push;
  logic                                   half_release;
  logic         [$clog2(BufferDepth)-1:0] read_address;
  logic                                   read_valid_s1;
  logic                                   read_last_s1;
  logic                                   read_valid_s2;
  wr_beat_t                               beat_s2;
  logic         [       AxiDataWidth-1:0] bin_mask_s2;
  logic         [       AxiDataWidth-1:0] beat_read_data;
  logic         [     BeatCountWidth-1:0] beat_fill;
  logic                                   cmd_push_valid;
  logic                                   cmd_push_ready;
  row_cmd_t                               cmd_push;
  row_cmd_t                               cmd_head;
  logic         [ $clog2(CmdDepth+1)-1:0] cmd_fill;
  // Credits keep the beat queue from overflowing, so its ready is only checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [                    1:0] half_free_d;
  logic         [                    1:0] half_full_d;
  logic                                   read_half_d;

  // Take input while the half being written is open or free, none in reset
  // A flush takes and drops every item, and the full halves still drain.
  assign range_in_ready = awake_q && (flush || write_open_q || half_free_q[write_half_q]);
  assign accept = range_in_valid && range_in_ready && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_half_q <= 1'b0;
      write_open_q <= 1'b0;
      valid_s1     <= 1'b0;
      awake_q      <= 1'b0;
    end else if (flush) begin
      awake_q      <= 1'b1;
      valid_s1     <= 1'b0;
      write_open_q <= 1'b0;
      write_half_q <= half_full_d[read_half_d] ? !read_half_d : read_half_d;
    end else begin
      awake_q  <= 1'b1;
      valid_s1 <= accept;
      if (accept && (range_in.kind != LaneEmpty)) begin
        write_open_q <= (range_in.kind == LaneSample) && !range_in.last;
        if ((range_in.kind == LaneEndFrame) || range_in.last) begin
          write_half_q <= !write_half_q;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      item_s1 <= range_in;
      half_s1 <= write_half_q;
    end
  end

  // Convert to 16 bits with the context's shift
  hr_round_sat #(
      .IN_WIDTH   (FftDataWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(4)
  ) u_round_re (
      .value_in (item_s1.value.re),
      .shift    (ctx_info[item_s1.ctx].desc.range_shift),
      .value_out(rounded.i),
      .saturated(rounded_re_sat)
  );

  hr_round_sat #(
      .IN_WIDTH   (FftDataWidth),
      .OUT_WIDTH  (SampleWidth),
      .SHIFT_WIDTH(4)
  ) u_round_im (
      .value_in (item_s1.value.im),
      .shift    (ctx_info[item_s1.ctx].desc.range_shift),
      .value_out(rounded.q),
      .saturated(rounded_im_sat)
  );

  assign keep = (KeptWidth'(item_s1.bin) < ctx_info[item_s1.ctx].desc.kept_bins);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1 && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      half_s2 <= half_s1;
      sample_s2 <= (item_s1.kind == LaneSample);
      close_s2 <= (item_s1.kind == LaneEndFrame) || ((item_s1.kind == LaneSample) && item_s1.last);
      keep_s2 <= keep;
      sat_s2 <= rounded_re_sat || rounded_im_sat;
      meta_s2.end_frame <= (item_s1.kind == LaneEndFrame);
      meta_s2.ctx <= item_s1.ctx;
      meta_s2.slot_pos <= item_s1.slot_pos;
      meta_s2.rx <= item_s1.rx;
      meta_s2.doppler_index <= item_s1.doppler_index;
      beat_bin_s2 <= item_s1.bin[BeatBinWidth-1:0];
      word_s2 <= item_s1.bin[BeatBinWidth+:WordWidth];
      value_s2 <= rounded;
    end
  end

  assign saturation = valid_s2 && sample_s2 && keep_s2 && sat_s2;
  assign saturation_ctx = meta_s2.ctx;

  // Track the two halves, and free every half a flush leaves unfilled
  always_comb begin
    half_free_d = half_free_q;
    half_full_d = half_full_q;
    if (accept && !write_open_q && (range_in.kind != LaneEmpty)) begin
      half_free_d[write_half_q] = 1'b0;
    end
    if (valid_s2 && close_s2 && !flush) begin
      half_full_d[half_s2] = 1'b1;
    end
    if (half_release) begin
      half_full_d[read_half_q] = 1'b0;
      half_free_d[read_half_q] = 1'b1;
    end
    if (flush) begin
      half_free_d = ~half_full_d;
    end
  end

  assign read_half_d = half_release ? !read_half_q : read_half_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_free_q <= '1;
      half_full_q <= '0;
    end else begin
      half_free_q <= half_free_d;
      half_full_q <= half_full_d;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && close_s2) begin
      half_meta_q[half_s2] <= meta_s2;
    end
  end

  // Store kept bins, one beat per word
  // Bins arrive in bit-reversed order, so the eight bins of a beat come in eight separate passes.
  // Each bin is written alone through the bit mask, and a drain read returns the whole beat.
  always_comb begin
    bin_mask_s2 = '0;
    bin_mask_s2[32*beat_bin_s2+:32] = '1;
  end

  hr_ram_1r1w_mask #(
      .WIDTH(AxiDataWidth),
      .DEPTH(BufferDepth)
  ) u_ram (
      .clk          (clk),
      .write_enable (valid_s2 && sample_s2 && keep_s2),
      .write_address({half_s2, word_s2}),
      .write_data   ({BinsPerBeat{value_s2}}),
      .write_mask   (bin_mask_s2),
      .read_enable  (read_issue),
      .read_address (read_address),
      .read_data    (beat_read_data)
  );

  // Drain a full half row by row
  assign drain_meta = half_meta_q[read_half_q];
  assign drain_ctx = ctx_info[drain_meta.ctx];
  assign credit = (32'(beat_fill) + 32'(read_valid_s1) + 32'(read_valid_s2)) < BeatDepth;
  assign read_issue = (drain_state_q == DrainRows) && credit && (beat_q || cmd_push_ready);
  assign row_done = read_issue && beat_q;
  assign eof_push = (drain_state_q == DrainIdle) && half_full_q[read_half_q] &&
      drain_meta.end_frame && cmd_push_ready;
  assign half_release = eof_push || (row_done && (row_q == last_row_q));
  assign read_address = {read_half_q, row_q, beat_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state_q <= DrainIdle;
      read_half_q   <= 1'b0;
      row_q         <= '0;
      last_row_q    <= '0;
      beat_q        <= 1'b0;
    end else begin
      if (half_release) begin
        read_half_q <= !read_half_q;
      end
      unique case (drain_state_q)
        DrainIdle: begin
          if (half_full_q[read_half_q] && !drain_meta.end_frame) begin
            drain_state_q <= DrainOffset;
          end
        end
        DrainOffset: begin
          drain_state_q <= DrainBase;
          row_q         <= '0;
          last_row_q    <= RowWidth'(drain_ctx.desc.kept_bins >> $clog2(GroupBins)) - 1'b1;
          beat_q        <= 1'b0;
        end
        DrainBase: drain_state_q <= DrainRows;
        DrainRows: begin
          if (read_issue) begin
            beat_q <= !beat_q;
          end
          if (row_done) begin
            row_q <= row_q + 1'b1;
          end
          if (half_release) begin
            drain_state_q <= DrainIdle;
          end
        end
        default:   drain_state_q <= DrainIdle;
      endcase
    end
  end

  // Build the row address from shifts and one running sum
  always_ff @(posedge clk) begin
    if (drain_state_q == DrainOffset) begin
      channel_offset_q <= (OffsetWidth'({drain_meta.slot_pos, drain_meta.rx}) <<
          (32'(drain_ctx.desc.log2_doppler) + RowBytesLog2)) |
          (OffsetWidth'(drain_meta.doppler_index) << RowBytesLog2);
      slot_size_q <= OffsetWidth'(drain_ctx.desc.tx_count) <<
          (32'(drain_ctx.desc.log2_doppler) + SlotShift);
    end
    if (drain_state_q == DrainBase) begin
      row_address_q <= {drain_ctx.cube_base, 12'h000} + AxiAddrWidth'(channel_offset_q);
    end else if (row_done) begin
      row_address_q <= row_address_q + AxiAddrWidth'(slot_size_q);
    end
  end

  // Queue the row command with its first beat
  assign cmd_push_valid = eof_push || (read_issue && !beat_q);
  assign cmd_push.end_frame = eof_push;
  assign cmd_push.ctx = drain_meta.ctx;
  assign cmd_push.cmd.address = row_address_q;
  assign cmd_push.cmd.beats_minus_one = AxiLenWidth'(1);
  assign cmd_push.cmd.tag = drain_ctx.cube_tag;

  hr_fifo #(
      .WIDTH($bits(row_cmd_t)),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(cmd_push_valid),
      .push_ready(cmd_push_ready),
      .push_data (cmd_push),
      .pop_valid (row_cmd_valid),
      .pop_ready (row_cmd_ready),
      .pop_data  (cmd_head),
      .fill_count(cmd_fill)
  );

  assign row_cmd_end_frame = cmd_head.end_frame;
  assign row_cmd_ctx = cmd_head.ctx;
  assign row_cmd = cmd_head.cmd;

  // Register the RAM output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s1 <= read_issue;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      read_last_s1 <= beat_q;
    end
    if (read_valid_s1) begin
      beat_s2.last <= read_last_s1;
      beat_s2.data <= beat_read_data;
    end
  end

  hr_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(BeatDepth)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(read_valid_s2),
      .push_ready(beat_push_ready),
      .push_data (beat_s2),
      .pop_valid (row_beat_valid),
      .pop_ready (row_beat_ready),
      .pop_data  (row_beat),
      .fill_count(beat_fill)
  );

  // Report an empty path
  assign idle = !valid_s1 && !valid_s2 && (half_free_q == '1) && (drain_state_q == DrainIdle) &&
      (cmd_fill == '0) && (beat_fill == '0) && !read_valid_s1 && !read_valid_s2;

endmodule
