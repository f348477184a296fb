// Register block

module hr_regs
  import hr_pkg::*;
#(
    parameter  int unsigned RANGE_LEN_MAX      = 1024,
    parameter  int unsigned DOPPLER_LEN_MAX    = 256,
    parameter  int unsigned TX_MAX             = 12,
    parameter  int unsigned COUNTER_STEP_WIDTH = 8,
    localparam int unsigned NumCounters        = 29,
    localparam int unsigned IrqBits            = 10,
    localparam int unsigned TableCount         = 5,
    localparam int unsigned RingIndexWidth     = 3,
    localparam int unsigned ReadIndexWidth     = 4,
    localparam int unsigned FillWidth          = 7
) (
    input logic clk,
    input logic rst_n,

    // APB4 target
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [ApbAddrWidth-1:0] paddr,
    input  logic [ApbDataWidth-1:0] pwdata,
    input  logic [             3:0] pstrb,
    // APB protection is not used by the block
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ApbDataWidth-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,

    // Control registers
    output logic                                                ctrl_enable,
    output logic                                                abort_request,
    output logic [FrameNumberWidth-1:0]                         expected_frame,
    output logic [                 7:0]                         status_mask,
    output logic [   AxiAddrWidth-1:12]                         cube_a_base,
    output logic [   AxiAddrWidth-1:12]                         cube_b_base,
    output logic [   AxiAddrWidth-1:12]                         spare_base,
    output logic [                15:0]                         mem_write_weights,
    output logic [                15:0]                         mem_read_weights,
    output logic [                 5:0]                         mem_ingest_slots,
    output logic [                 4:0]                         skew_shift,
    output logic [  RingIndexWidth-1:0]                         ring_producer,
    output logic [     RingEntries-1:0][15:0][ApbDataWidth-1:0] desc_words,

    // Sequencer state
    input logic                               seq_abort_active,
    input logic                               seq_abort_done,
    input logic   [  RingIndexWidth-1:0]      seq_ring_consumer,
    input logic   [FrameNumberWidth-1:0]      seq_frame_number,
    input owner_e [                 1:0]      seq_buffer_owner,
    input logic   [     NumContexts-1:0]      seq_ctx_open,
    input logic   [      TableCount-1:0][1:0] seq_locked_banks,
    input logic   [                15:0]      raw_incomplete,

    // Interrupts and counters
    input  logic [    IrqBits-1:0]                         irq_set,
    output logic                                           irq_frame_done,
    output logic                                           irq_error,
    input  logic [NumCounters-1:0][COUNTER_STEP_WIDTH-1:0] counter_step,

    // Logs, histograms and skid high-water marks
    output logic [ReadIndexWidth-1:0]                   log_read_index,
    input  logic [       NumMmic-1:0][ApbDataWidth-1:0] crc_log_read_data,
    input  logic [       NumMmic-1:0][             3:0] crc_log_pointer,
    input  logic [       NumMmic-1:0][ApbDataWidth-1:0] arrival_data,
    input  logic [       NumMmic-1:0][             4:0] arrival_pointer,
    input  logic [       NumMmic-1:0][ApbDataWidth-1:0] histogram_data,
    input  logic [       NumMmic-1:0][   FillWidth-1:0] skid_high_water,

    // Table windows
    output logic       [TableCount-1:0]                   table_req_valid,
    input  logic       [TableCount-1:0]                   table_req_ready,
    output table_req_t                                    table_req,
    input  logic       [TableCount-1:0]                   table_rsp_valid,
    input  logic       [TableCount-1:0][ApbDataWidth-1:0] table_rsp_data
);

  // Register addresses
  localparam logic [ApbAddrWidth-1:0] AddrId = 16'h0000;
  localparam logic [ApbAddrWidth-1:0] AddrVersion = 16'h0004;
  localparam logic [ApbAddrWidth-1:0] AddrCtrl = 16'h0008;
  localparam logic [ApbAddrWidth-1:0] AddrStatus = 16'h000C;
  localparam logic [ApbAddrWidth-1:0] AddrIrqStatus = 16'h0010;
  localparam logic [ApbAddrWidth-1:0] AddrIrqEnable = 16'h0014;
  localparam logic [ApbAddrWidth-1:0] AddrExpectedFrame = 16'h0018;
  localparam logic [ApbAddrWidth-1:0] AddrStatusMask = 16'h001C;
  localparam logic [ApbAddrWidth-1:0] AddrCubeALow = 16'h0020;
  localparam logic [ApbAddrWidth-1:0] AddrCubeAHigh = 16'h0024;
  localparam logic [ApbAddrWidth-1:0] AddrCubeBLow = 16'h0028;
  localparam logic [ApbAddrWidth-1:0] AddrCubeBHigh = 16'h002C;
  localparam logic [ApbAddrWidth-1:0] AddrSpareLow = 16'h0030;
  localparam logic [ApbAddrWidth-1:0] AddrSpareHigh = 16'h0034;
  localparam logic [ApbAddrWidth-1:0] AddrWriteWeights = 16'h0038;
  localparam logic [ApbAddrWidth-1:0] AddrReadWeights = 16'h003C;
  localparam logic [ApbAddrWidth-1:0] AddrReserved = 16'h0040;
  localparam logic [ApbAddrWidth-1:0] AddrProducer = 16'h0044;
  localparam logic [ApbAddrWidth-1:0] AddrConsumer = 16'h0048;
  localparam logic [ApbAddrWidth-1:0] AddrFrameNumber = 16'h004C;
  localparam logic [ApbAddrWidth-1:0] AddrRawStatus = 16'h0050;
  localparam logic [ApbAddrWidth-1:0] AddrSkewShift = 16'h0520;

  // Reset values
  localparam logic [15:0] WriteWeightsReset = 16'h0406;
  localparam logic [15:0] ReadWeightsReset = 16'h0101;
  localparam logic [5:0] IngestSlotsReset = 6'd14;
  localparam logic [7:0] StatusMaskReset = 8'hFF;
  localparam logic [4:0] SkewShiftReset = 5'd4;

  // Defined bits of each descriptor word
  localparam logic [15:0][ApbDataWidth-1:0] DescMask = {
    32'hFFFF_FFFF,
    32'h7FFF_FFFF,
    32'hFFFF_FFFF,
    32'h003F_FFFF,
    32'h0000_FFFF,
    32'hFFFF_1FFF,
    32'h00FF_FFFF,
    32'h000F_FFFF,
    32'h007F_FFFF,
    32'hFFFF_F000,
    32'h001F_FFFF,
    32'hFFFF_FFE0,
    32'h7FFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0FFF_FFFF
  };

  localparam int unsigned VirtualEntries = 16 * TX_MAX;
  localparam int unsigned RingCountLimit = RingEntries;

  typedef enum logic [2:0] {
    ApbIdle    = 3'd0,
    ApbRespond = 3'd1,
    ApbTable   = 3'd2,
    ApbWait    = 3'd3,
    ApbWindow  = 3'd4
  } apb_state_e;

  // Register state
  logic                                                                  ctrl_enable_q;
  logic                                                                  abort_request_q;
  logic       [         IrqBits-1:0]                                     irq_status_q;
  logic       [         IrqBits-1:0]                                     irq_enable_q;
  logic       [FrameNumberWidth-1:0]                                     expected_frame_q;
  logic       [                 7:0]                                     status_mask_q;
  logic       [   AxiAddrWidth-1:12]                                     cube_a_base_q;
  logic       [   AxiAddrWidth-1:12]                                     cube_b_base_q;
  logic       [   AxiAddrWidth-1:12]                                     spare_base_q;
  logic       [                15:0]                                     write_weights_q;
  logic       [                15:0]                                     read_weights_q;
  logic       [                 5:0]                                     ingest_slots_q;
  logic       [                 4:0]                                     skew_shift_q;
  logic       [  RingIndexWidth-1:0]                                     producer_q;
  logic       [     RingEntries-1:0][            15:0][ApbDataWidth-1:0] desc_q;
  logic       [     NumCounters-1:0][ApbDataWidth-1:0]                   counter_value;
  logic                                                                  irq_frame_done_q;
  logic                                                                  irq_error_q;

  // Access decode
  logic                                                                  access;
  logic       [    ApbDataWidth-1:0]                                     write_mask;
  logic       [    ApbDataWidth-1:0]                                     merged;
  logic       [    ApbDataWidth-1:0]                                     status_word;
  logic                                                                  reg_hit;
  logic                                                                  reg_read_only;
  logic       [    ApbDataWidth-1:0]                                     reg_read_data;
  logic                                                                  counter_hit;
  logic       [                 4:0]                                     counter_index;
  logic                                                                  desc_hit;
  logic                                                                  window_hit;
  logic       [    ApbDataWidth-1:0]                                     window_data;
  logic       [       MmicWidth-1:0]                                     window_port;
  logic       [                 1:0]                                     desc_entry;
  logic       [                 3:0]                                     desc_word;
  logic                                                                  table_hit;
  table_e                                                                table_id;
  logic                                                                  table_bank;
  logic       [                 9:0]                                     table_index;
  logic       [  RingIndexWidth-1:0]                                     producer_next;
  logic       [  RingIndexWidth-1:0]                                     producer_count;
  logic                                                                  overfill;
  logic                                                                  access_error;
  logic                                                                  reg_write;
  logic                                                                  start_table;

  // Response and table access state
  apb_state_e                                                            state_q;
  logic       [    ApbDataWidth-1:0]                                     rdata_q;
  logic                                                                  error_q;
  table_req_t                                                            request_q;

  // Merge write data into the current value under the byte strobes
  for (genvar lane = 0; lane < 4; lane++) begin : g_strobe
    assign write_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  assign merged = (reg_read_data & ~write_mask) | (pwdata & write_mask);

  assign access = state_q == ApbIdle && psel && penable;

  // Compose the status word
  always_comb begin
    status_word        = '0;
    status_word[0]     = seq_abort_done;
    status_word[1]     = seq_buffer_owner[0] == OwnerIngest || seq_buffer_owner[1] == OwnerIngest;
    status_word[2]     = seq_buffer_owner[0] == OwnerPost || seq_buffer_owner[1] == OwnerPost;
    status_word[5:4]   = seq_buffer_owner[0];
    status_word[7:6]   = seq_buffer_owner[1];
    status_word[10:8]  = producer_q - seq_ring_consumer;
    status_word[13:12] = seq_ctx_open;
  end

  // Decode the control, status and counter registers
  assign counter_hit = paddr[ApbAddrWidth-1:7] == 9'h002 && 32'(paddr[6:2]) < NumCounters;
  assign counter_index = paddr[6:2];
  assign desc_hit = paddr[ApbAddrWidth-1:8] == 8'h08;
  assign window_hit = paddr[ApbAddrWidth-1:8] == 8'h02 || paddr[ApbAddrWidth-1:8] == 8'h03 ||
      paddr[ApbAddrWidth-1:8] == 8'h04;
  assign window_port = paddr[7:6];
  assign log_read_index = paddr[5:2];

  // Select the window word, read one cycle after the address
  always_comb begin
    unique case (paddr[9:8])
      2'd2: window_data = crc_log_read_data[window_port];
      2'd3: window_data = arrival_data[window_port];
      default: window_data = histogram_data[window_port];
    endcase
  end
  assign desc_entry = paddr[7:6];
  assign desc_word  = paddr[5:2];

  always_comb begin
    reg_hit       = 1'b1;
    reg_read_only = 1'b0;
    reg_read_data = '0;
    unique case ({
      paddr[ApbAddrWidth-1:2], 2'b00
    })
      AddrId: begin
        reg_read_only = 1'b1;
        reg_read_data = BlockId;
      end
      AddrVersion: begin
        reg_read_only = 1'b1;
        reg_read_data = BlockVersion;
      end
      AddrCtrl: reg_read_data[1:0] = {seq_abort_active, ctrl_enable_q};
      AddrStatus: begin
        reg_read_only = 1'b1;
        reg_read_data = status_word;
      end
      AddrIrqStatus: reg_read_data[IrqBits-1:0] = irq_status_q;
      AddrIrqEnable: reg_read_data[IrqBits-1:0] = irq_enable_q;
      AddrExpectedFrame: reg_read_data[FrameNumberWidth-1:0] = expected_frame_q;
      AddrStatusMask: reg_read_data[7:0] = status_mask_q;
      AddrCubeALow: reg_read_data[31:12] = cube_a_base_q[31:12];
      AddrCubeAHigh: reg_read_data[7:0] = cube_a_base_q[AxiAddrWidth-1:32];
      AddrCubeBLow: reg_read_data[31:12] = cube_b_base_q[31:12];
      AddrCubeBHigh: reg_read_data[7:0] = cube_b_base_q[AxiAddrWidth-1:32];
      AddrSpareLow: reg_read_data[31:12] = spare_base_q[31:12];
      AddrSpareHigh: reg_read_data[7:0] = spare_base_q[AxiAddrWidth-1:32];
      AddrWriteWeights: reg_read_data[15:0] = write_weights_q;
      AddrReadWeights: reg_read_data[15:0] = read_weights_q;
      AddrReserved: reg_read_data[5:0] = ingest_slots_q;
      AddrProducer: reg_read_data[2:0] = producer_q;
      AddrConsumer: begin
        reg_read_only = 1'b1;
        reg_read_data[2:0] = seq_ring_consumer;
      end
      AddrFrameNumber: begin
        reg_read_only = 1'b1;
        reg_read_data[FrameNumberWidth-1:0] = seq_frame_number;
      end
      AddrRawStatus: begin
        reg_read_only = 1'b1;
        reg_read_data[15:0] = raw_incomplete;
      end
      AddrSkewShift: reg_read_data[4:0] = skew_shift_q;
      default: begin
        reg_hit = 1'b0;
        if (counter_hit) begin
          reg_hit       = 1'b1;
          reg_read_only = 1'b1;
          reg_read_data = counter_value[counter_index];
        end else if (desc_hit) begin
          reg_hit       = 1'b1;
          reg_read_data = desc_q[desc_entry][desc_word];
        end else if (window_hit) begin
          reg_hit       = 1'b1;
          reg_read_only = 1'b1;
        end else if (paddr[ApbAddrWidth-1:4] == 12'h050) begin
          reg_hit            = 1'b1;
          reg_read_only      = 1'b1;
          reg_read_data[3:0] = crc_log_pointer[paddr[3:2]];
        end else if (paddr[ApbAddrWidth-1:4] == 12'h051) begin
          reg_hit            = 1'b1;
          reg_read_only      = 1'b1;
          reg_read_data[4:0] = arrival_pointer[paddr[3:2]];
        end else if (paddr[ApbAddrWidth-1:4] == 12'h053) begin
          reg_hit                      = 1'b1;
          reg_read_only                = 1'b1;
          reg_read_data[FillWidth-1:0] = skid_high_water[paddr[3:2]];
        end
      end
    endcase
  end

  // Decode the table windows
  always_comb begin
    table_hit   = 1'b0;
    table_id    = TableRangeWindow;
    table_bank  = 1'b0;
    table_index = paddr[11:2];
    if (paddr[15:13] == 3'b010) begin
      table_hit   = 32'(paddr[11:2]) < RANGE_LEN_MAX;
      table_id    = TableRangeWindow;
      table_bank  = paddr[12];
      table_index = paddr[11:2];
    end else if (paddr[15:11] == 5'b01100) begin
      table_hit   = 32'(paddr[9:2]) < DOPPLER_LEN_MAX;
      table_id    = TableDopplerWindow;
      table_bank  = paddr[10];
      table_index = 10'(paddr[9:2]);
    end else if (paddr[15:7] == 9'b0110_1000_0) begin
      table_hit   = 1'b1;
      table_id    = TableRxCal;
      table_bank  = paddr[6];
      table_index = 10'(paddr[5:2]);
    end else if (paddr[15:11] == 5'b01110) begin
      table_hit   = 32'(paddr[9:2]) < VirtualEntries;
      table_id    = TableVaCal;
      table_bank  = paddr[10];
      table_index = 10'(paddr[9:2]);
    end else if (paddr[15:11] == 5'b01111) begin
      table_hit   = 32'(paddr[9:2]) < VirtualEntries;
      table_id    = TableAntenna;
      table_bank  = paddr[10];
      table_index = 10'(paddr[9:2]);
    end
  end

  // Refuse a producer step that would hold more than four descriptors
  assign producer_next = pstrb[0] ? pwdata[2:0] : producer_q;
  assign producer_count = producer_next - seq_ring_consumer;
  assign overfill = {paddr[ApbAddrWidth-1:2], 2'b00} == AddrProducer &&
      32'(producer_count) > RingCountLimit;

  // Decide the response of the access
  assign access_error = paddr[1:0] != 2'b00 || !(reg_hit || table_hit) ||
      (pwrite && reg_hit && (reg_read_only || overfill)) ||
      (pwrite && table_hit && (pstrb != 4'hF || seq_locked_banks[table_id][table_bank]));
  assign reg_write = access && pwrite && reg_hit && !access_error;
  assign start_table = access && table_hit && !access_error;

  // Step the APB access
  // A write completes when its owner takes it. A read takes the first response after the take,
  // because an owner may still be acknowledging an earlier write in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ApbIdle;
      error_q <= 1'b0;
    end else begin
      unique case (state_q)
        ApbIdle: begin
          if (access) begin
            error_q <= access_error;
            if (start_table) begin
              state_q <= ApbTable;
            end else if (window_hit && !access_error) begin
              state_q <= ApbWindow;
            end else begin
              state_q <= ApbRespond;
            end
          end
        end
        ApbTable: begin
          if (table_req_ready[request_q.table_id]) begin
            state_q <= request_q.write ? ApbRespond : ApbWait;
          end
        end
        ApbWait: begin
          if (table_rsp_valid[request_q.table_id]) begin
            state_q <= ApbRespond;
          end
        end
        ApbWindow: state_q <= ApbRespond;
        default:   state_q <= ApbIdle;
      endcase
    end
  end

  // Capture read data and the table request
  always_ff @(posedge clk) begin
    if (access) begin
      rdata_q <= (pwrite || access_error || table_hit) ? '0 : reg_read_data;
    end else if (state_q == ApbWait && table_rsp_valid[request_q.table_id]) begin
      rdata_q <= table_rsp_data[request_q.table_id];
    end else if (state_q == ApbWindow) begin
      rdata_q <= window_data;
    end
    if (start_table) begin
      request_q.table_id <= table_id;
      request_q.bank     <= table_bank;
      request_q.write    <= pwrite;
      request_q.index    <= table_index;
      request_q.data     <= pwrite ? pwdata : '0;
    end
  end

  assign pready  = state_q == ApbRespond;
  assign pslverr = state_q == ApbRespond && error_q;
  assign prdata  = rdata_q;

  // Forward one table access at a time to the unit that owns the table
  always_comb begin
    table_req_valid = '0;
    if (state_q == ApbTable) begin
      table_req_valid[request_q.table_id] = 1'b1;
    end
  end

  assign table_req = request_q;

  // Write the control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q    <= 1'b0;
      abort_request_q  <= 1'b0;
      irq_enable_q     <= '0;
      expected_frame_q <= '0;
      status_mask_q    <= StatusMaskReset;
      cube_a_base_q    <= '0;
      cube_b_base_q    <= '0;
      spare_base_q     <= '0;
      write_weights_q  <= WriteWeightsReset;
      read_weights_q   <= ReadWeightsReset;
      ingest_slots_q   <= IngestSlotsReset;
      skew_shift_q     <= SkewShiftReset;
      producer_q       <= '0;
    end else begin
      abort_request_q <= reg_write && {paddr[ApbAddrWidth-1:2], 2'b00} == AddrCtrl &&
          pstrb[0] && pwdata[1];
      if (reg_write) begin
        unique case ({
          paddr[ApbAddrWidth-1:2], 2'b00
        })
          AddrCtrl: ctrl_enable_q <= merged[0];
          AddrIrqEnable: irq_enable_q <= merged[IrqBits-1:0];
          AddrExpectedFrame: expected_frame_q <= merged[FrameNumberWidth-1:0];
          AddrStatusMask: status_mask_q <= merged[7:0];
          AddrCubeALow: cube_a_base_q[31:12] <= merged[31:12];
          AddrCubeAHigh: cube_a_base_q[AxiAddrWidth-1:32] <= merged[7:0];
          AddrCubeBLow: cube_b_base_q[31:12] <= merged[31:12];
          AddrCubeBHigh: cube_b_base_q[AxiAddrWidth-1:32] <= merged[7:0];
          AddrSpareLow: spare_base_q[31:12] <= merged[31:12];
          AddrSpareHigh: spare_base_q[AxiAddrWidth-1:32] <= merged[7:0];
          AddrWriteWeights: write_weights_q <= merged[15:0];
          AddrReadWeights: read_weights_q <= merged[15:0];
          AddrReserved: ingest_slots_q <= merged[5:0];
          AddrProducer: producer_q <= producer_next;
          AddrSkewShift: skew_shift_q <= merged[4:0];
          default: ;
        endcase
      end
    end
  end

  // Write the descriptor entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q <= '0;
    end else if (reg_write && desc_hit) begin
      desc_q[desc_entry][desc_word] <= merged & DescMask[desc_word];
    end
  end

  // Set interrupt bits from events, clear them by writing ones
  // A set in the same cycle as the clear wins, so that no event is lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q     <= '0;
      irq_frame_done_q <= 1'b0;
      irq_error_q      <= 1'b0;
    end else begin
      if (reg_write && {paddr[ApbAddrWidth-1:2], 2'b00} == AddrIrqStatus) begin
        irq_status_q <= (irq_status_q & ~(pwdata[IrqBits-1:0] & write_mask[IrqBits-1:0])) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_frame_done_q <= irq_status_q[0] && irq_enable_q[0];
      irq_error_q      <= |(irq_status_q[IrqBits-1:1] & irq_enable_q[IrqBits-1:1]);
    end
  end

  hr_regs_counters #(
      .COUNTERS  (NumCounters),
      .STEP_WIDTH(COUNTER_STEP_WIDTH)
  ) u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .counter_step (counter_step),
      .counter_value(counter_value)
  );

  // Drive the outputs
  assign ctrl_enable       = ctrl_enable_q;
  assign abort_request     = abort_request_q;
  assign expected_frame    = expected_frame_q;
  assign status_mask       = status_mask_q;
  assign cube_a_base       = cube_a_base_q;
  assign cube_b_base       = cube_b_base_q;
  assign spare_base        = spare_base_q;
  assign mem_write_weights = write_weights_q;
  assign mem_read_weights  = read_weights_q;
  assign mem_ingest_slots  = ingest_slots_q;
  assign skew_shift        = skew_shift_q;
  assign ring_producer     = producer_q;
  assign desc_words        = desc_q;
  assign irq_frame_done    = irq_frame_done_q;
  assign irq_error         = irq_error_q;

endmodule
