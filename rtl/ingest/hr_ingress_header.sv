// Ingress header checks

module hr_ingress_header
  import hr_pkg::*;
#(
    parameter  int unsigned PORT_INDEX  = 0,
    localparam int unsigned StatusWidth = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           enable,
    // Reserved header bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ StreamWidth-1:0] header_data_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ingest_ctx_t [ NumContexts-1:0] ctx_info,
    input  logic        [ StatusWidth-1:0] status_mask,
    output logic                           header_ok_s4,
    output logic        [ContextWidth-1:0] header_ctx_s4
);

  localparam int unsigned SampleCountWidth = 11;
  localparam int unsigned ChirpCountWidth = TxWidth + (1 << Log2LenWidth) - 1;
  localparam int unsigned RemainderWidth = TxWidth;
  localparam int unsigned HighBits = ChirpWidth / 2;
  localparam int unsigned LowBits = ChirpWidth - HighBits;

  // Split the header fields
  logic [                31:0] header_sync;
  logic [FrameNumberWidth-1:0] header_frame;
  logic [      ChirpWidth-1:0] header_chirp;
  logic [         TxWidth-1:0] header_tx_index;
  logic [       MmicWidth-1:0] header_mmic;
  logic [SampleCountWidth-1:0] header_samples;
  logic [     StatusWidth-1:0] header_status;

  assign header_sync     = header_data_s1[31:0];
  assign header_frame    = header_data_s1[47:32];
  assign header_chirp    = header_data_s1[57:48];
  assign header_tx_index = header_data_s1[67:64];
  assign header_mmic     = header_data_s1[69:68];
  assign header_samples  = header_data_s1[82:72];
  assign header_status   = header_data_s1[103:96];

  // Take one step of a restoring remainder by the TX count
  // The remainder stays below the TX count (12 at most), so four bits and a five-bit trial suffice.
  function automatic logic [RemainderWidth-1:0] remainder_step(
      input logic [RemainderWidth-1:0] remainder, input logic next_bit,
      input logic [TxWidth-1:0] divisor);
    logic [RemainderWidth:0] trial;
    trial = {remainder, next_bit};
    if (trial >= {1'b0, divisor}) begin
      trial = trial - {1'b0, divisor};
    end
    return trial[RemainderWidth-1:0];
  endfunction

  // Match the frame to an open context
  logic [    NumContexts-1:0]              frame_hit;
  logic [   ContextWidth-1:0]              ctx_select;
  logic [        TxWidth-1:0]              ctx_tx_count;
  logic [   Log2LenWidth-1:0]              ctx_log2_doppler;
  logic [   Log2LenWidth-1:0]              ctx_log2_samples;
  logic [       ChirpWidth:0]              ctx_trigger_count;
  logic [          TxMax-1:0][TxWidth-1:0] ctx_tx_sequence;
  logic [ChirpCountWidth-1:0]              ctx_chirp_count;
  logic [ SampleCountWidth:0]              ctx_sample_count;
  logic                                    fields_ok_d;

  always_comb begin
    for (int ctx = 0; ctx < NumContexts; ctx++) begin
      frame_hit[ctx] = ctx_info[ctx].open && ctx_info[ctx].frame_number == header_frame;
    end
  end

  // Prefer context 0 when both match, which needs two open frames 65,536 apart
  assign ctx_select = frame_hit[0] ? ContextWidth'(0) : ContextWidth'(1);
  assign ctx_tx_count = ctx_info[ctx_select].desc.tx_count;
  assign ctx_log2_doppler = ctx_info[ctx_select].desc.log2_doppler;
  assign ctx_log2_samples = ctx_info[ctx_select].desc.log2_samples;
  assign ctx_trigger_count = ctx_info[ctx_select].trigger_count;
  assign ctx_tx_sequence = ctx_info[ctx_select].desc.tx_sequence;
  assign ctx_chirp_count = ChirpCountWidth'(ctx_tx_count) << ctx_log2_doppler;
  assign ctx_sample_count = (SampleCountWidth + 1)'(1) << ctx_log2_samples;

  // Check the plain fields against that context
  assign fields_ok_d = header_sync == SyncWord &&
      frame_hit != '0 &&
      ChirpCountWidth'(header_chirp) < ctx_chirp_count &&
      (ChirpWidth + 1)'(header_chirp) < ctx_trigger_count &&
      header_mmic == MmicWidth'(PORT_INDEX) &&
      {1'b0, header_samples} == ctx_sample_count &&
      (header_status & status_mask) == '0;

  // Register the first results
  logic                                 fields_ok_s2_q;
  logic [ContextWidth-1:0]              ctx_s2_q;
  logic [     TxWidth-1:0]              tx_count_s2_q;
  logic [       TxMax-1:0][TxWidth-1:0] tx_sequence_s2_q;
  logic [     TxWidth-1:0]              tx_index_s2_q;
  logic [  ChirpWidth-1:0]              chirp_s2_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      fields_ok_s2_q   <= fields_ok_d;
      ctx_s2_q         <= ctx_select;
      tx_count_s2_q    <= ctx_tx_count;
      tx_sequence_s2_q <= ctx_tx_sequence;
      tx_index_s2_q    <= header_tx_index;
      chirp_s2_q       <= header_chirp;
    end
  end

  // Reduce the high chirp bits
  logic [RemainderWidth-1:0] remainder_high_d;

  always_comb begin
    remainder_high_d = '0;
    for (int bit_index = ChirpWidth - 1; bit_index >= int'(LowBits); bit_index--) begin
      remainder_high_d = remainder_step(remainder_high_d, chirp_s2_q[bit_index], tx_count_s2_q);
    end
  end

  logic                                   fields_ok_s3_q;
  logic [  ContextWidth-1:0]              ctx_s3_q;
  logic [       TxWidth-1:0]              tx_count_s3_q;
  logic [         TxMax-1:0][TxWidth-1:0] tx_sequence_s3_q;
  logic [       TxWidth-1:0]              tx_index_s3_q;
  logic [       LowBits-1:0]              chirp_low_s3_q;
  logic [RemainderWidth-1:0]              remainder_high_s3_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      fields_ok_s3_q      <= fields_ok_s2_q;
      ctx_s3_q            <= ctx_s2_q;
      tx_count_s3_q       <= tx_count_s2_q;
      tx_sequence_s3_q    <= tx_sequence_s2_q;
      tx_index_s3_q       <= tx_index_s2_q;
      chirp_low_s3_q      <= chirp_s2_q[LowBits-1:0];
      remainder_high_s3_q <= remainder_high_d;
    end
  end

  // Reduce the low chirp bits and check the TX slot
  logic [RemainderWidth-1:0] slot_position;
  logic                      tx_ok_d;

  always_comb begin
    slot_position = remainder_high_s3_q;
    for (int bit_index = LowBits - 1; bit_index >= 0; bit_index--) begin
      slot_position = remainder_step(slot_position, chirp_low_s3_q[bit_index], tx_count_s3_q);
    end
  end

  assign tx_ok_d = slot_position < RemainderWidth'(TxMax) &&
      tx_sequence_s3_q[slot_position] == tx_index_s3_q;

  // Register the verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_ok_s4  <= 1'b0;
      header_ctx_s4 <= '0;
    end else if (enable) begin
      header_ok_s4  <= fields_ok_s3_q && tx_ok_d;
      header_ctx_s4 <= ctx_s3_q;
    end
  end

endmodule
