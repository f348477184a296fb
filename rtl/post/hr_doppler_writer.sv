// Doppler output writer

module hr_doppler_writer
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    parameter int unsigned CORNER_HALF_BYTES = 262144,
    localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX),
    localparam int unsigned CornerDepth = CORNER_HALF_BYTES / 64,
    localparam int unsigned CornerAddrWidth = $clog2(CornerDepth)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              clear,
    input  logic                              run_start,
    input  logic        [   Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic        [        TxWidth-1:0] cfg_tx_count,
    input  logic        [     OctetWidth-1:0] cfg_last_octet,
    input  logic                              cfg_merged,
    input  logic        [GroupCountWidth-1:0] cfg_last_group,
    input  logic        [  AxiAddrWidth-1:12] cfg_cube_base,
    input  logic        [  AxiAddrWidth-1:12] cfg_spare_base,
    input  logic        [GroupCountWidth-1:0] reader_writer_groups_done,
    input  logic        [                1:0] corner_writer_full,
    input  block_info_t [                1:0] corner_writer_info,
    output logic                              writer_read_enable,
    output logic                              writer_read_half,
    output logic                              writer_read_path,
    output logic        [CornerAddrWidth-1:0] writer_read_address,
    input  logic        [   AxiDataWidth-1:0] writer_read_data,
    output logic                              writer_release_valid,
    output logic                              writer_release_half,
    output logic                              wr_cmd_valid,
    input  logic                              wr_cmd_ready,
    output wr_cmd_t                           wr_cmd,
    output logic                              wr_beat_valid,
    input  logic                              wr_beat_ready,
    output wr_beat_t                          wr_beat,
    output logic                              tag_close_valid,
    output logic        [       TagWidth-1:0] tag_close_tag,
    output logic                              writer_done
);

  localparam int unsigned BeatAddrWidth = AxiAddrWidth - 5;
  localparam int unsigned HalfBeatsWidth = $clog2(CORNER_HALF_BYTES / 32 + 1);
  localparam int unsigned BurstWidth = 7;
  localparam int unsigned BeatFifoDepth = 8;
  localparam int unsigned CmdFifoDepth = 4;
  localparam int unsigned IndexWidth = OctetWidth + PairWidth + Log2DopplerMax;

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkSlot  = 2'd1,
    WalkPlace = 2'd2,
    WalkRun   = 2'd3
  } walk_state_e;

  typedef struct packed {
    wr_cmd_t cmd;
    logic    final_burst;
  } cmd_entry_t;

  // Walker
  walk_state_e                               walk_state_q;
  logic                                      half_q;
  block_info_t                               info_q;
  logic        [          AxiAddrWidth-1:12] slot_base_q;
  logic        [          AxiAddrWidth-1:12] next_slot_q;
  logic        [          BeatAddrWidth-1:0] cell_address_q;
  logic        [          BeatAddrWidth-1:0] beat_address_q;
  logic        [          BeatAddrWidth-1:0] next_cell_address;
  logic        [                        3:0] bin_q;
  logic        [         Log2DopplerMax-1:0] doppler_q;
  logic        [             OctetWidth-1:0] octet_q;
  logic        [             BurstWidth-1:0] burst_left_q;
  logic        [         HalfBeatsWidth-1:0] half_left_q;
  logic                                      last_written_q;
  logic        [         Log2DopplerMax-1:0] doppler_last;
  logic        [          AxiAddrWidth-1:12] slot_step;
  logic        [         HalfBeatsWidth-1:0] half_beats;
  logic        [          BeatAddrWidth-1:0] cell_step;
  logic                                      block_ready;
  logic                                      room;
  logic                                      burst_start;
  logic                                      issue;
  logic                                      cell_end;
  logic                                      half_end;
  logic        [               BurstWidth:0] to_boundary;
  logic        [               BurstWidth:0] run_left;
  logic        [               BurstWidth:0] burst_length;
  logic                                      beat_last;

  // Read pipeline and queues
  logic                                      valid_r1_q;
  logic                                      last_r1_q;
  logic                                      valid_r2_q;
  wr_beat_t                                  beat_r2_q;
  logic                                      cmd_push_ready;
  cmd_entry_t                                cmd_push;
  logic                                      cmd_pop_valid;
  cmd_entry_t                                cmd_pop;
  logic        [ $clog2(CmdFifoDepth+1)-1:0] cmd_fill;
  // The room check keeps this high, as the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      beat_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [$clog2(BeatFifoDepth+1)-1:0] beat_fill;
  logic                                      tag_close_q;
  logic        [               TagWidth-1:0] tag_close_tag_q;

  // Derive slot and cell strides from T and D
  // A group slot is V D 64 bytes, T D / 4 in 4 KB units, and one cell holds V channels, 2 T beats.
  assign doppler_last = Log2DopplerMax'((1 << cfg_log2_doppler) - 1);
  assign slot_step = (AxiAddrWidth - 12)'({cfg_tx_count, Log2DopplerMax'(0)} >>
                                          (Log2LenWidth'(Log2DopplerMax + 2) - cfg_log2_doppler));
  assign half_beats = HalfBeatsWidth'((32'(cfg_last_octet) + 32'd1) << (cfg_log2_doppler + 3'd4));
  assign cell_step = BeatAddrWidth'({cfg_tx_count, 1'b0});
  assign next_cell_address = cell_address_q + cell_step;

  // Start a block once its half is full and its slot has been read
  assign block_ready = corner_writer_full[half_q] &&
      GroupCountWidth'(corner_writer_info[half_q].group) <= reader_writer_groups_done;

  // Size the burst at its first beat
  // Merged blocks are contiguous and end at 2 KB multiples. Other cells end their own burst, which
  // is cut at a 4 KB boundary when G is not a power of two.
  assign to_boundary = (BurstWidth + 1)'(128) - (BurstWidth + 1)'(beat_address_q[6:0]);
  assign run_left = cfg_merged ?
      (half_left_q >= HalfBeatsWidth'(64) ? (BurstWidth + 1)'(64) : (BurstWidth + 1)'(half_left_q)) :
      (BurstWidth + 1)'(cfg_last_octet - octet_q) + 1'b1;
  assign burst_length = run_left < to_boundary ? run_left : to_boundary;

  assign room = 32'(beat_fill) + 32'(valid_r1_q) + 32'(valid_r2_q) < BeatFifoDepth;
  assign burst_start = burst_left_q == '0;
  assign issue = walk_state_q == WalkRun && room && (!burst_start || cmd_push_ready);
  assign cell_end = octet_q == cfg_last_octet;
  assign half_end = half_left_q == HalfBeatsWidth'(1);
  assign beat_last = burst_start ? burst_length == (BurstWidth + 1)'(1) :
      burst_left_q == BurstWidth'(1);

  always_comb begin
    cmd_push.cmd.address = {beat_address_q, 5'b0};
    cmd_push.cmd.beats_minus_one = AxiLenWidth'(burst_length - 1'b1);
    cmd_push.cmd.tag = TagGroupBase + TagWidth'(info_q.group);
    cmd_push.final_burst = info_q.group_last && half_left_q == HalfBeatsWidth'(burst_length);
  end

  // Walk cells in address order, eight channels per beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q   <= WalkIdle;
      half_q         <= 1'b0;
      burst_left_q   <= '0;
      last_written_q <= 1'b0;
    end else if (clear) begin
      walk_state_q   <= WalkIdle;
      half_q         <= 1'b0;
      burst_left_q   <= '0;
      last_written_q <= 1'b0;
    end else if (run_start) begin
      walk_state_q   <= WalkIdle;
      half_q         <= 1'b0;
      burst_left_q   <= '0;
      last_written_q <= 1'b0;
    end else begin
      case (walk_state_q)
        WalkIdle: begin
          if (block_ready) begin
            walk_state_q <= WalkSlot;
          end
        end
        WalkSlot: begin
          walk_state_q <= WalkPlace;
        end
        WalkPlace: begin
          walk_state_q <= WalkRun;
        end
        default: begin
          if (issue) begin
            burst_left_q <= burst_start ? BurstWidth'(burst_length - 1'b1) : burst_left_q - 1'b1;
            if (half_end) begin
              walk_state_q <= WalkIdle;
              half_q       <= !half_q;
              if (info_q.group_last && GroupCountWidth'(info_q.group) == cfg_last_group) begin
                last_written_q <= 1'b1;
              end
            end
          end
        end
      endcase
    end
  end

  // Count cells and octets of the block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_q      <= '0;
      half_left_q <= '0;
      bin_q       <= '0;
      doppler_q   <= '0;
      octet_q     <= '0;
    end else if (clear) begin
      info_q      <= '0;
      half_left_q <= '0;
      bin_q       <= '0;
      doppler_q   <= '0;
      octet_q     <= '0;
    end else begin
      case (walk_state_q)
        WalkIdle: begin
          info_q <= corner_writer_info[half_q];
        end
        WalkPlace: begin
          half_left_q <= half_beats;
          bin_q       <= '0;
          doppler_q   <= '0;
          octet_q     <= '0;
        end
        WalkRun: begin
          if (issue) begin
            half_left_q <= half_left_q - 1'b1;
            octet_q     <= octet_q + 1'b1;
            if (cell_end) begin
              octet_q   <= '0;
              doppler_q <= doppler_q + 1'b1;
              if (doppler_q == doppler_last) begin
                doppler_q <= '0;
                bin_q     <= bin_q + 1'b1;
              end
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Step the slot, cell and beat addresses
  always_ff @(posedge clk) begin
    if (run_start) begin
      next_slot_q <= cfg_cube_base;
    end
    case (walk_state_q)
      WalkSlot: begin
        if (info_q.first_channel == '0) begin
          slot_base_q <= info_q.group == '0 ? cfg_spare_base : next_slot_q;
          if (info_q.group != '0) begin
            next_slot_q <= next_slot_q + slot_step;
          end
        end
      end
      WalkPlace: begin
        cell_address_q <= {slot_base_q, 7'b0} + BeatAddrWidth'(info_q.first_channel[VirtChanWidth-1:3]);
        beat_address_q <= {slot_base_q, 7'b0} + BeatAddrWidth'(info_q.first_channel[VirtChanWidth-1:3]);
      end
      WalkRun: begin
        if (issue) begin
          beat_address_q <= beat_address_q + 1'b1;
          if (cell_end) begin
            cell_address_q <= next_cell_address;
            beat_address_q <= next_cell_address;
          end
        end
      end
      default: begin
      end
    endcase
  end

  // Free the half after its last read
  assign writer_release_valid = issue && half_end;
  assign writer_release_half = half_q;

  // Read the eight lanes of the cell
  assign writer_read_enable = issue;
  assign writer_read_half = half_q;
  assign writer_read_path = bin_q[0];
  assign writer_read_address = CornerAddrWidth'(({octet_q, bin_q[3:1], Log2DopplerMax'(0)} >>
                                                (Log2LenWidth'(Log2DopplerMax) - cfg_log2_doppler)) |
                                               IndexWidth'(doppler_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1_q <= 1'b0;
      valid_r2_q <= 1'b0;
    end else if (clear) begin
      valid_r1_q <= 1'b0;
      valid_r2_q <= 1'b0;
    end else begin
      valid_r1_q <= issue;
      valid_r2_q <= valid_r1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      last_r1_q <= beat_last;
    end
    if (valid_r1_q) begin
      beat_r2_q.data <= writer_read_data;
      beat_r2_q.last <= last_r1_q;
    end
  end

  // Queue commands and beats toward the memory port
  hr_fifo #(
      .WIDTH($bits(cmd_entry_t)),
      .DEPTH(CmdFifoDepth)
  ) u_cmd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(issue && burst_start),
      .push_ready(cmd_push_ready),
      .push_data (cmd_push),
      .pop_valid (cmd_pop_valid),
      .pop_ready (wr_cmd_ready),
      .pop_data  (cmd_pop),
      .fill_count(cmd_fill)
  );

  hr_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(BeatFifoDepth)
  ) u_beat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .push_valid(valid_r2_q),
      .push_ready(beat_push_ready),
      .push_data (beat_r2_q),
      .pop_valid (wr_beat_valid),
      .pop_ready (wr_beat_ready),
      .pop_data  (wr_beat),
      .fill_count(beat_fill)
  );

  assign wr_cmd_valid = cmd_pop_valid;
  assign wr_cmd = cmd_pop.cmd;

  // Close the group tag once its last command is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_close_q <= 1'b0;
    end else if (clear) begin
      tag_close_q <= 1'b0;
    end else begin
      tag_close_q <= cmd_pop_valid && wr_cmd_ready && cmd_pop.final_burst;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_pop_valid && wr_cmd_ready) begin
      tag_close_tag_q <= cmd_pop.cmd.tag;
    end
  end

  assign tag_close_valid = tag_close_q;
  assign tag_close_tag = tag_close_tag_q;
  assign writer_done = last_written_q && walk_state_q == WalkIdle && !valid_r1_q && !valid_r2_q &&
      cmd_fill == '0 && beat_fill == '0;

endmodule
