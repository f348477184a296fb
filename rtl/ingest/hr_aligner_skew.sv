// Arrival-time logs and skew histograms

module hr_aligner_skew
  import hr_pkg::*;
#(
    parameter  int unsigned NUM_MMIC        = hr_pkg::NumMmic,
    localparam int unsigned ShiftWidth      = 5,
    localparam int unsigned ReadIndexWidth  = 4,
    localparam int unsigned LogPointerWidth = 5
) (
    input logic clk,
    input logic rst_n,

    // Closed chirps with the headers that joined them
    input logic                                    close_valid,
    input logic [ContextWidth-1:0]                 close_ctx,
    input logic [  ChirpWidth-1:0]                 close_chirp,
    input logic [    NUM_MMIC-1:0]                 close_joined,
    input logic [    NUM_MMIC-1:0][StampWidth-1:0] close_stamps,
    input logic [  ShiftWidth-1:0]                 skew_shift,

    // Offsets of each closed chirp for the frame statistics
    output logic                                    offset_valid_q,
    output logic [ContextWidth-1:0]                 offset_ctx_q,
    output logic [    NUM_MMIC-1:0]                 offset_joined_q,
    output logic [    NUM_MMIC-1:0][StampWidth-1:0] offset_q,

    // Register reads
    input  logic [ReadIndexWidth-1:0]                      read_index,
    output logic [      NUM_MMIC-1:0][   ApbDataWidth-1:0] arrival_read_data_q,
    output logic [      NUM_MMIC-1:0][   ApbDataWidth-1:0] histogram_read_data_q,
    output logic [      NUM_MMIC-1:0][LogPointerWidth-1:0] arrival_pointer
);

  localparam int unsigned Bins = 16;
  localparam int unsigned BinIndexWidth = $clog2(Bins);
  localparam int unsigned LogEntries = 16;
  localparam int unsigned EntryIndexWidth = $clog2(LogEntries);
  localparam int unsigned LogOffsetWidth = 16;
  localparam int unsigned CountWidth = 32;

  typedef logic signed [StampWidth-1:0] stamp_difference_t;

  typedef struct packed {
    logic [ChirpWidth-1:0]     chirp;
    logic [LogOffsetWidth-1:0] offset;
  } arrival_entry_t;

  // Find the earliest joined header, the lowest MMIC on a tie
  logic [NUM_MMIC-1:0] first;

  always_comb begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      first[mmic] = close_joined[mmic];
      for (int other = 0; other < NUM_MMIC; other++) begin
        if (other != mmic && close_joined[other]) begin
          if (other < mmic) begin
            first[mmic] &= stamp_difference_t'(close_stamps[mmic] - close_stamps[other]) < 0;
          end else begin
            first[mmic] &= stamp_difference_t'(close_stamps[mmic] - close_stamps[other]) <= 0;
          end
        end
      end
    end
  end

  logic                                    valid_s1_q;
  logic [ContextWidth-1:0]                 ctx_s1_q;
  logic [  ChirpWidth-1:0]                 chirp_s1_q;
  logic [    NUM_MMIC-1:0]                 joined_s1_q;
  logic [    NUM_MMIC-1:0]                 first_s1_q;
  logic [    NUM_MMIC-1:0][StampWidth-1:0] stamps_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= close_valid && close_joined != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid) begin
      ctx_s1_q    <= close_ctx;
      chirp_s1_q  <= close_chirp;
      joined_s1_q <= close_joined;
      first_s1_q  <= first;
      stamps_s1_q <= close_stamps;
    end
  end

  // Subtract the earliest stamp
  logic [StampWidth-1:0] earliest;
  logic [ChirpWidth-1:0] chirp_s2_q;

  always_comb begin
    earliest = '0;
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      earliest |= first_s1_q[mmic] ? stamps_s1_q[mmic] : '0;
    end
  end

  // Reset the context with the valid, because it leaves the unit as a one-bit select
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_valid_q <= 1'b0;
      offset_ctx_q   <= '0;
    end else begin
      offset_valid_q <= valid_s1_q;
      if (valid_s1_q) begin
        offset_ctx_q <= ctx_s1_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      offset_joined_q <= joined_s1_q;
      chirp_s2_q      <= chirp_s1_q;
      for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
        offset_q[mmic] <= stamps_s1_q[mmic] - earliest;
      end
    end
  end

  // Bin and clamp each offset
  logic                                             valid_s3_q;
  logic           [NUM_MMIC-1:0]                    joined_s3_q;
  logic           [NUM_MMIC-1:0][BinIndexWidth-1:0] bin_s3_q;
  arrival_entry_t [NUM_MMIC-1:0]                    entry_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= offset_valid_q;
    end
  end

  logic [NUM_MMIC-1:0][StampWidth-1:0] shifted;
  logic [NUM_MMIC-1:0][BinIndexWidth-1:0] bin;
  arrival_entry_t [NUM_MMIC-1:0] entry;

  always_comb begin
    for (int mmic = 0; mmic < NUM_MMIC; mmic++) begin
      shifted[mmic] = offset_q[mmic] >> skew_shift;
      bin[mmic] = shifted[mmic] >= StampWidth'(Bins) ? BinIndexWidth'(Bins - 1) : BinIndexWidth'(shifted[mmic]);
      entry[mmic].chirp = chirp_s2_q;
      entry[mmic].offset = offset_q[mmic] > StampWidth'({LogOffsetWidth{1'b1}}) ? '1 :
          offset_q[mmic][LogOffsetWidth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (offset_valid_q) begin
      joined_s3_q <= offset_joined_q;
      bin_s3_q    <= bin;
      entry_s3_q  <= entry;
    end
  end

  // Count each bin and log each header
  for (genvar mmic = 0; mmic < NUM_MMIC; mmic++) begin : g_mmic
    logic [Bins-1:0][CountWidth-1:0] histogram_q;
    arrival_entry_t [LogEntries-1:0] log_q;
    logic [EntryIndexWidth-1:0] pointer_q;
    logic wrapped_q;
    logic write;
    logic [CountWidth:0] count_next;

    assign write = valid_s3_q && joined_s3_q[mmic];
    assign count_next = {1'b0, histogram_q[bin_s3_q[mmic]]} + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        histogram_q <= '0;
      end else if (write && !count_next[CountWidth]) begin
        histogram_q[bin_s3_q[mmic]] <= count_next[CountWidth-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_q     <= '0;
        pointer_q <= '0;
        wrapped_q <= 1'b0;
      end else if (write) begin
        log_q[pointer_q] <= entry_s3_q[mmic];
        pointer_q        <= pointer_q + 1'b1;
        if (pointer_q == EntryIndexWidth'(LogEntries - 1)) begin
          wrapped_q <= 1'b1;
        end
      end
    end

    // Read one word of each window
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arrival_read_data_q[mmic]   <= '0;
        histogram_read_data_q[mmic] <= '0;
      end else begin
        arrival_read_data_q[mmic]   <= ApbDataWidth'(log_q[read_index]);
        histogram_read_data_q[mmic] <= histogram_q[read_index];
      end
    end

    assign arrival_pointer[mmic] = {wrapped_q, pointer_q};
  end

endmodule
