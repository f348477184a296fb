// Chirp aligner lane readout

module hr_aligner_lane
  import hr_pkg::*;
  import hr_aligner_pkg::*;
#(
    parameter  int unsigned RANGE_LEN_MAX = hr_pkg::RangeLenMax,
    parameter  int unsigned NUM_MMIC      = hr_pkg::NumMmic,
    parameter  int unsigned LANE          = 0,
    localparam int unsigned MmicPerLane   = NUM_MMIC / NumLanes,
    localparam int unsigned WordsPerRx    = RANGE_LEN_MAX / WordSamples,
    localparam int unsigned WordWidth     = $clog2(WordsPerRx),
    localparam int unsigned BankAddrWidth = SlotWidth + RxIndexWidth + WordWidth
) (
    input logic clk,
    input logic rst_n,
    input logic discard,

    // Job of the current chirp
    input  logic      readout_lane_start,
    input  lane_job_t readout_lane_job,
    output logic      lane_readout_ready,

    // Ring reads from the banks of this lane
    output logic [MmicPerLane-1:0]                    lane_bank_read,
    output logic [MmicPerLane-1:0][BankAddrWidth-1:0] lane_bank_address,
    input  logic [MmicPerLane-1:0]                    bank_lane_grant,
    input  logic [MmicPerLane-1:0][RingWordWidth-1:0] bank_lane_data,

    // Chirp means of the lane's MMICs
    input iq16_t [MmicPerLane-1:0][RingSlots-1:0][RxPerMmic-1:0] port_lane_mean,

    // Lane stream
    output logic  lane_valid_q,
    input  logic  lane_ready,
    output lane_t lane_data_q
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned PointerWidth = $clog2(FifoDepth);
  localparam int unsigned FillWidth = $clog2(FifoDepth + 1);
  localparam int unsigned PositionWidth = $clog2(WordSamples);
  localparam int unsigned SelectWidth = MmicPerLane > 1 ? $clog2(MmicPerLane) : 1;
  localparam int unsigned RxBase = LANE * MmicPerLane * RxPerMmic;

  typedef enum logic [1:0] {
    StateIdle   = 2'd0,
    StateRead   = 2'd1,
    StateMarker = 2'd2
  } state_e;

  // Walk through the channels of the job
  state_e                         state_q;
  lane_job_t                      job_q;
  logic       [  SelectWidth-1:0] select_q;
  rx_index_t                      rx_q;
  logic       [    WordWidth-1:0] word_q;
  logic                           has_next_mmic;
  logic       [  SelectWidth-1:0] next_select;
  logic       [  SelectWidth-1:0] first_select;
  logic                           room;
  logic                           word_last;
  logic                           job_done;
  logic                           read_fire;
  logic                           marker_fire;
  logic       [    FillWidth-1:0] reserved_q;

  // Words in flight from the ring
  logic                           pending_valid_q;
  logic       [  SelectWidth-1:0] pending_select_q;
  lane_word_t                     pending_q;
  lane_word_t                     pending_d;

  // Word queue and sample serializer
  lane_word_t [    FifoDepth-1:0] fifo_q;
  logic       [ PointerWidth-1:0] write_pointer_q;
  logic       [ PointerWidth-1:0] read_pointer_q;
  logic       [    FillWidth-1:0] fill_q;
  lane_word_t                     head;
  lane_word_t                     arriving;
  lane_t                          lane_d;
  logic       [PositionWidth-1:0] position_q;
  logic                           out_free;
  logic                           emit;
  logic                           pop;

  // Pick the first and following MMICs of the mask
  always_comb begin
    first_select = '0;
    for (int index = MmicPerLane - 1; index >= 0; index--) begin
      if (readout_lane_job.mmic_mask[index]) begin
        first_select = SelectWidth'(index);
      end
    end
  end

  always_comb begin
    has_next_mmic = 1'b0;
    next_select   = select_q;
    for (int index = MmicPerLane - 1; index >= 0; index--) begin
      if (job_q.mmic_mask[index] && SelectWidth'(index) > select_q) begin
        has_next_mmic = 1'b1;
        next_select   = SelectWidth'(index);
      end
    end
  end

  assign room = reserved_q < FillWidth'(FifoDepth);
  assign read_fire = state_q == StateRead && room && bank_lane_grant[select_q];
  assign marker_fire = state_q == StateMarker && room;

  for (genvar mmic = 0; mmic < MmicPerLane; mmic++) begin : g_bank
    assign lane_bank_read[mmic] = state_q == StateRead && room && select_q == SelectWidth'(mmic);
    assign lane_bank_address[mmic] = {job_q.slot, rx_q, word_q};
  end

  // Finish a job in the cycle of its last read or marker, so the next job starts at once
  assign word_last = LaneWordWidth'(word_q) == job_q.word_last;
  assign job_done = marker_fire ||
      (read_fire && word_last && rx_q == RxIndexWidth'(RxPerMmic - 1) && !has_next_mmic);
  assign lane_readout_ready = state_q == StateIdle || job_done;

  // Step through words, RX and MMICs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= StateIdle;
      select_q <= '0;
      rx_q     <= '0;
      word_q   <= '0;
      job_q    <= '0;
    end else if (discard) begin
      state_q <= StateIdle;
    end else if (readout_lane_start) begin
      job_q    <= readout_lane_job;
      select_q <= first_select;
      rx_q     <= '0;
      word_q   <= '0;
      state_q  <= readout_lane_job.kind == LaneSample ? StateRead : StateMarker;
    end else if (job_done) begin
      state_q <= StateIdle;
    end else if (read_fire) begin
      if (!word_last) begin
        word_q <= word_q + 1'b1;
      end else begin
        word_q <= '0;
        rx_q   <= rx_q + 1'b1;
        if (rx_q == RxIndexWidth'(RxPerMmic - 1)) begin
          select_q <= next_select;
        end
      end
    end
  end

  // Describe the word being read
  always_comb begin
    pending_d               = '0;
    pending_d.kind          = job_q.kind;
    pending_d.ctx           = job_q.ctx;
    pending_d.chirp         = job_q.chirp;
    pending_d.slot_pos      = job_q.slot_pos;
    pending_d.doppler_index = job_q.doppler_index;
    pending_d.rx            = RxWidth'(RxBase) + RxWidth'({select_q, rx_q});
    pending_d.word          = LaneWordWidth'(word_q);
    pending_d.last_word     = word_last;
    pending_d.capture       = job_q.capture;
    if (state_q == StateRead) begin
      pending_d.dc_mean = port_lane_mean[select_q][job_q.slot][rx_q];
    end else begin
      pending_d.rx = RxWidth'(RxBase);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else begin
      pending_valid_q <= !discard && (read_fire || marker_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire || marker_fire) begin
      pending_q        <= pending_d;
      pending_select_q <= select_q;
    end
  end

  // Queue ring words with their description
  always_comb begin
    arriving = pending_q;
    arriving.data = pending_q.kind == LaneSample ? bank_lane_data[pending_select_q] : '0;
  end

  always_ff @(posedge clk) begin
    if (pending_valid_q) begin
      fifo_q[write_pointer_q] <= arriving;
    end
  end

  assign head = fifo_q[read_pointer_q];
  assign out_free = !lane_valid_q || lane_ready;
  assign emit = out_free && fill_q != '0 && !discard;
  assign pop = emit && (head.kind != LaneSample || position_q == PositionWidth'(WordSamples - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      fill_q          <= '0;
      reserved_q      <= '0;
      position_q      <= '0;
    end else if (discard) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      fill_q          <= '0;
      reserved_q      <= '0;
      position_q      <= '0;
    end else begin
      if (pending_valid_q) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + 1'b1;
        position_q     <= '0;
      end else if (emit) begin
        position_q <= position_q + 1'b1;
      end
      fill_q <= fill_q + FillWidth'(pending_valid_q) - FillWidth'(pop);
      reserved_q <= reserved_q + FillWidth'(read_fire || marker_fire) - FillWidth'(pop);
    end
  end

  // Send one sample or marker per accepted cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
    end else if (out_free) begin
      lane_valid_q <= emit;
    end
  end

  always_comb begin
    lane_d               = '0;
    lane_d.kind          = head.kind;
    lane_d.ctx           = head.ctx;
    lane_d.chirp         = head.chirp;
    lane_d.slot_pos      = head.slot_pos;
    lane_d.doppler_index = head.doppler_index;
    lane_d.rx            = head.rx;
    lane_d.capture       = head.capture;
    if (head.kind == LaneSample) begin
      lane_d.index   = {head.word, position_q};
      lane_d.first   = head.word == '0 && position_q == '0;
      lane_d.last    = head.last_word && position_q == PositionWidth'(WordSamples - 1);
      lane_d.dc_mean = head.dc_mean;
      lane_d.sample  = head.data[position_q*SampleBits+:SampleBits];
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      lane_data_q <= lane_d;
    end
  end

endmodule
