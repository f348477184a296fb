// Doppler tile reader

module hr_doppler_reader
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter int unsigned DOPPLER_LEN_MAX = 256,
    localparam int unsigned Log2DopplerMax = $clog2(DOPPLER_LEN_MAX),
    localparam int unsigned SlotWidth = Log2DopplerMax - 3,
    localparam int unsigned SlotCountWidth = SlotWidth + 1,
    localparam int unsigned BufferAddrWidth = Log2DopplerMax + 2
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           run_start,
    input  logic     [   Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic     [        TxWidth-1:0] cfg_tx_count,
    input  logic     [  VirtChanWidth-1:0] cfg_last_channel,
    input  logic     [GroupCountWidth-1:0] cfg_last_group,
    input  logic     [      SlotWidth-1:0] cfg_slot_mask,
    input  logic     [  AxiAddrWidth-1:12] cfg_cube_base,
    input  logic     [ SlotCountWidth-1:0] feeder_reader_freed_count,
    output logic                           rd_cmd_valid,
    input  logic                           rd_cmd_ready,
    output rd_cmd_t                        rd_cmd,
    input  logic                           rd_beat_valid,
    output logic                           rd_beat_ready,
    // Beats are counted here, and the memory port reports read errors itself
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_beat_t                       rd_beat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           frag_read_enable,
    output logic     [     ChirpWidth-1:0] frag_read_chirp,
    input  logic     [        NumMmic-1:0] frag_read_bits,
    output logic                           buffer_write_enable,
    output logic     [BufferAddrWidth-1:0] buffer_write_address,
    output logic     [   AxiDataWidth-1:0] buffer_write_data,
    output logic     [ SlotCountWidth-1:0] reader_feeder_filled_count,
    output logic     [GroupCountWidth-1:0] reader_writer_groups_done
);

  localparam int unsigned BeatIndexWidth = Log2DopplerMax + 1;
  // Keep one bit at a 16-row maximum, where every channel is one burst
  localparam int unsigned BurstCountWidth = Log2DopplerMax > 5 ? Log2DopplerMax - 4 : 1;

  // Issue side
  logic                          issue_active_q;
  logic    [   AxiAddrWidth-1:5] issue_address_q;
  logic    [BurstCountWidth-1:0] issue_burst_q;
  logic    [BurstCountWidth-1:0] bursts_minus_one;
  logic    [  VirtChanWidth-1:0] issue_channel_q;
  logic    [GroupCountWidth-1:0] issue_group_q;
  logic    [ SlotCountWidth-1:0] started_count_q;
  logic    [ SlotCountWidth-1:0] occupancy;
  logic                          block_start;
  logic                          slot_free;
  logic                          short_bursts;
  logic                          cmd_load;
  logic                          last_burst;
  logic                          cmd_valid_q;
  rd_cmd_t                       cmd_q;

  // Return side
  logic                          beat_ready_q;
  logic    [ BeatIndexWidth-1:0] return_beat_q;
  logic    [  VirtChanWidth-1:0] return_channel_q;
  logic    [     ChirpWidth-1:0] return_chirp_q;
  logic    [ SlotCountWidth-1:0] return_count_q;
  logic    [ SlotCountWidth-1:0] filled_count_q;
  logic    [GroupCountWidth-1:0] groups_done_q;
  logic    [  VirtChanWidth-1:0] next_channel;
  logic                          return_fire;
  logic                          return_row_end;
  logic                          return_block_end;
  logic                          return_group_end;
  logic    [      SlotWidth-1:0] return_slot;
  logic    [BufferAddrWidth-1:0] return_address;

  logic                          valid_s1_q;
  logic    [   AxiDataWidth-1:0] data_s1_q;
  logic    [BufferAddrWidth-1:0] address_s1_q;
  logic    [      MmicWidth-1:0] mmic_s1_q;
  logic                          block_end_s1_q;
  logic                          group_end_s1_q;

  logic                          valid_s2_q;
  logic    [   AxiDataWidth-1:0] data_s2_q;
  logic    [BufferAddrWidth-1:0] address_s2_q;
  logic                          present_s2_q;
  logic                          block_end_s2_q;
  logic                          group_end_s2_q;

  // Size the bursts of one channel
  // A 16-row channel is one 32-beat burst, longer ones are 64-beat bursts.
  assign short_bursts = cfg_log2_doppler == Log2LenWidth'(4);
  assign bursts_minus_one = short_bursts ? '0 :
      BurstCountWidth'((1 << (cfg_log2_doppler - Log2LenWidth'(5))) - 1);

  // Keep a free input slot for every started channel
  assign occupancy = started_count_q - feeder_reader_freed_count;
  assign slot_free = occupancy <= SlotCountWidth'(cfg_slot_mask);
  assign block_start = issue_burst_q == '0;
  assign last_burst = issue_burst_q == bursts_minus_one;
  assign cmd_load = issue_active_q && (!cmd_valid_q || rd_cmd_ready) && (!block_start || slot_free);

  // Walk the buffer in address order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q  <= 1'b0;
      issue_burst_q   <= '0;
      issue_channel_q <= '0;
      issue_group_q   <= '0;
      started_count_q <= '0;
      cmd_valid_q     <= 1'b0;
    end else if (clear) begin
      issue_active_q  <= 1'b0;
      issue_burst_q   <= '0;
      issue_channel_q <= '0;
      issue_group_q   <= '0;
      started_count_q <= '0;
      cmd_valid_q     <= 1'b0;
    end else if (run_start) begin
      issue_active_q  <= 1'b1;
      issue_burst_q   <= '0;
      issue_channel_q <= '0;
      issue_group_q   <= '0;
      started_count_q <= '0;
      cmd_valid_q     <= 1'b0;
    end else begin
      if (rd_cmd_ready) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_load) begin
        cmd_valid_q <= 1'b1;
        if (block_start) begin
          started_count_q <= started_count_q + 1'b1;
        end
        if (last_burst) begin
          issue_burst_q <= '0;
          if (issue_channel_q == cfg_last_channel) begin
            issue_channel_q <= '0;
            issue_group_q   <= issue_group_q + 1'b1;
            if (issue_group_q == cfg_last_group) begin
              issue_active_q <= 1'b0;
            end
          end else begin
            issue_channel_q <= issue_channel_q + 1'b1;
          end
        end else begin
          issue_burst_q <= issue_burst_q + 1'b1;
        end
      end
    end
  end

  // Load the next command
  always_ff @(posedge clk) begin
    if (run_start) begin
      issue_address_q <= {cfg_cube_base, 7'b0};
    end else if (cmd_load) begin
      cmd_q.address         <= {issue_address_q, 5'b0};
      cmd_q.beats_minus_one <= short_bursts ? AxiLenWidth'(31) : AxiLenWidth'(63);
      issue_address_q       <= issue_address_q + (short_bursts ? 32 : 64);
    end
  end

  assign rd_cmd_valid = cmd_valid_q;
  assign rd_cmd = cmd_q;

  // Take every beat out of reset, its slot is reserved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_ready_q <= 1'b0;
    end else if (clear) begin
      beat_ready_q <= 1'b0;
    end else begin
      beat_ready_q <= 1'b1;
    end
  end

  assign rd_beat_ready = beat_ready_q;
  assign return_fire = rd_beat_valid && beat_ready_q;
  assign return_row_end = return_beat_q[0];
  assign return_block_end = return_beat_q == BeatIndexWidth'((2 << cfg_log2_doppler) - 1);
  assign return_group_end = return_block_end && return_channel_q == cfg_last_channel;
  assign next_channel = return_channel_q == cfg_last_channel ? '0 : return_channel_q + 1'b1;
  assign return_slot = return_count_q[SlotWidth-1:0] & cfg_slot_mask;

  // Place the beat in its slot of 2 D words
  assign return_address = BufferAddrWidth'(({return_slot, BeatIndexWidth'(0)} >>
                                            (Log2LenWidth'(Log2DopplerMax) - cfg_log2_doppler)) |
                                           {{SlotWidth{1'b0}}, return_beat_q});

  // Follow rows and chirps of the returning channel
  // The chirp of row d of channel 16 p + rx is d T + p, so it steps by T per row. The slot
  // moves on with the last beat, ahead of the filled count, because the next channel's
  // beats can follow back to back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_beat_q    <= '0;
      return_channel_q <= '0;
      return_chirp_q   <= '0;
      return_count_q   <= '0;
    end else if (clear) begin
      return_beat_q    <= '0;
      return_channel_q <= '0;
      return_chirp_q   <= '0;
      return_count_q   <= '0;
    end else if (run_start) begin
      return_beat_q    <= '0;
      return_channel_q <= '0;
      return_chirp_q   <= '0;
      return_count_q   <= '0;
    end else if (return_fire) begin
      return_beat_q <= return_beat_q + 1'b1;
      if (return_block_end) begin
        return_count_q   <= return_count_q + 1'b1;
        return_beat_q    <= '0;
        return_channel_q <= next_channel;
        return_chirp_q   <= ChirpWidth'(next_channel[VirtChanWidth-1:4]);
      end else if (return_row_end) begin
        return_chirp_q <= return_chirp_q + ChirpWidth'(cfg_tx_count);
      end
    end
  end

  // Look up the fragment of the row
  assign frag_read_enable = return_fire;
  assign frag_read_chirp  = return_chirp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else if (clear) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= return_fire;
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (return_fire) begin
      data_s1_q      <= rd_beat.data;
      address_s1_q   <= return_address;
      mmic_s1_q      <= return_channel_q[3:2];
      block_end_s1_q <= return_block_end;
      group_end_s1_q <= return_group_end;
    end
    if (valid_s1_q) begin
      data_s2_q      <= data_s1_q;
      address_s2_q   <= address_s1_q;
      present_s2_q   <= frag_read_bits[mmic_s1_q];
      block_end_s2_q <= block_end_s1_q;
      group_end_s2_q <= group_end_s1_q;
    end
  end

  // Write the row, or zeros for a missing fragment
  assign buffer_write_enable  = valid_s2_q;
  assign buffer_write_address = address_s2_q;
  assign buffer_write_data    = present_s2_q ? data_s2_q : '0;

  // Count filled channels and groups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_count_q <= '0;
      groups_done_q  <= '0;
    end else if (clear) begin
      filled_count_q <= '0;
      groups_done_q  <= '0;
    end else if (run_start) begin
      filled_count_q <= '0;
      groups_done_q  <= '0;
    end else if (valid_s2_q && block_end_s2_q) begin
      filled_count_q <= filled_count_q + 1'b1;
      if (group_end_s2_q) begin
        groups_done_q <= groups_done_q + 1'b1;
      end
    end
  end

  assign reader_feeder_filled_count = filled_count_q;
  assign reader_writer_groups_done  = groups_done_q;

endmodule
