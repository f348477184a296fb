// Doppler accumulator fed in the feeder's order

module hr_doppler_accumulate_cells
  import hr_pkg::*;
  import hr_doppler_pkg::*;
#(
    parameter  int unsigned DOPPLER_LEN_MAX = 16,
    localparam int unsigned Log2DopplerMax  = $clog2(DOPPLER_LEN_MAX)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                clear,
    input  logic                                enable,
    input  logic           [  Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic           [               3:0] cfg_shift,
    input  logic           [               4:0] cfg_map_shift,
    input  logic                                fft_valid,
    input  logic                                fft_first,
    input  logic                                fft_last,
    input  logic           [Log2DopplerMax-1:0] fft_bin,
    input  cplx24_t        [     PathCount-1:0] fft_data,
    input  transform_tag_t                      fft_tag,
    input  logic           [               4:0] fft_sat_count,
    output logic                                convert_valid,
    output convert_t                            convert_data,
    output logic                                map_wr_valid,
    output map_wr_t                             map_wr,
    output logic                                map_clamp_event,
    output logic                                group_done_valid,
    output logic           [    GroupWidth-1:0] group_done_group,
    output logic           [               5:0] sat_event_count
);

  localparam int unsigned Cells = 8 * DOPPLER_LEN_MAX;
  localparam int unsigned AddressWidth = PairWidth + Log2DopplerMax;
  localparam int unsigned CellWidth = $bits(acc_cell_t);

  logic                    write_s4;
  logic                    flush_s4;
  logic [AddressWidth-1:0] address_s1;
  logic [AddressWidth-1:0] address_s4;
  logic [   CellWidth-1:0] sum_s4;
  logic                    read_s1;
  logic                    pending;
  logic [       Cells-1:0] written_q;
  logic [   CellWidth-1:0] gold_q        [Cells];
  logic [   CellWidth-1:0] gate_cells    [Cells];
  logic                    init_q = 1'b1;

  hr_doppler_accumulate #(
      .DOPPLER_LEN_MAX(DOPPLER_LEN_MAX)
  ) u_accumulate (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .enable          (enable),
      .cfg_log2_doppler(cfg_log2_doppler),
      .cfg_shift       (cfg_shift),
      .cfg_map_shift   (cfg_map_shift),
      .fft_valid       (fft_valid),
      .fft_first       (fft_first),
      .fft_last        (fft_last),
      .fft_bin         (fft_bin),
      .fft_data        (fft_data),
      .fft_tag         (fft_tag),
      .fft_sat_count   (fft_sat_count),
      .convert_valid   (convert_valid),
      .convert_data    (convert_data),
      .map_wr_valid    (map_wr_valid),
      .map_wr          (map_wr),
      .map_clamp_event (map_clamp_event),
      .group_done_valid(group_done_valid),
      .group_done_group(group_done_group),
      .sat_event_count (sat_event_count)
  );

  // Start in reset, then let reset come at any time
  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Probe the odd-bin bank and its pipeline
  assign write_s4 = u_accumulate.valid_s4_q && enable && !u_accumulate.flags_s4_q.flush;
  assign flush_s4 = u_accumulate.flags_s4_q.flush;
  assign address_s1 = u_accumulate.flags_s1.address;
  assign address_s4 = u_accumulate.flags_s4_q.address;
  assign sum_s4 = u_accumulate.sum_s4_q[1];
  assign read_s1 = u_accumulate.read_enable[1];

  // Unpack the faulty bank, pair p and pair p + 4 share a word
  always_comb begin
    for (int index = 0; index < Cells; index++) begin
      gate_cells[index] = u_accumulate.g_bank[1].u_ram.u_ram.g_flops.storage_q[
          index%(Cells/2)][(index/(Cells/2))*CellWidth+:CellWidth];
    end
  end

  // Keep the bank of the unchanged accumulator
  // The write enable is the original line, so this array is the gold copy's bank.
  always_ff @(posedge clk) begin
    if (write_s4) begin
      gold_q[address_s4] <= sum_s4;
    end
  end

  // Mark the cells that a first channel has written since the last abort and flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (clear) begin
      written_q <= '0;
    end else if (enable && u_accumulate.valid_s4_q) begin
      if (flush_s4) begin
        written_q[address_s4] <= 1'b0;
      end else if (u_accumulate.flags_s4_q.first_channel) begin
        written_q[address_s4] <= 1'b1;
      end
    end
  end

  // Read only written cells with no write of the same cell still in flight
  always_comb begin
    pending = (u_accumulate.valid_s2_q && u_accumulate.flags_s2_q.address == address_s1) ||
        (u_accumulate.valid_s3_q && u_accumulate.flags_s3_q.address == address_s1) ||
        (u_accumulate.valid_s4_q && address_s4 == address_s1);
    if (rst_n && read_s1) begin
      assume (written_q[address_s1] && !pending);
    end
  end

  // Check that every read of the faulty bank returns the gold value
  always_ff @(posedge clk) begin
    if (rst_n && read_s1) begin
      assert (gate_cells[address_s1] == gold_q[address_s1]);
    end
  end

  // Hold the written cells equal except the one at stage 4
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < Cells; index++) begin
        if (written_q[index] && !(u_accumulate.valid_s4_q && address_s4 == AddressWidth'(index)))
        begin
          assert (gate_cells[index] == gold_q[index]);
        end
      end
    end
  end

  // Let the stage-4 cell hold its old value or the sum that it is about to take
  always_ff @(posedge clk) begin
    if (rst_n && u_accumulate.valid_s4_q && !flush_s4 && written_q[address_s4]) begin
      assert (gate_cells[address_s4] == gold_q[address_s4] || gate_cells[address_s4] == sum_s4);
    end
  end

  // Keep the last sum in its cell after stage 4 empties
  always_ff @(posedge clk) begin
    if (rst_n && !u_accumulate.valid_s4_q && !flush_s4 && written_q[address_s4]) begin
      assert (gold_q[address_s4] == sum_s4);
    end
  end

endmodule
