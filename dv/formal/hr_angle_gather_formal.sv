// Angle gather formal harness

module hr_angle_gather_formal
  import hr_pkg::*;
  import hr_angle_pkg::*;
(
    input logic clk,

    // Abort and frame settings
    input logic                     clear,
    input logic [      TxWidth-1:0] cfg_tx_count,
    input logic [ Log2LenWidth-1:0] cfg_log2_doppler,
    input logic [             31:0] cfg_reciprocal,
    input logic [AxiAddrWidth-1:12] cfg_cube_base,
    input logic [AxiAddrWidth-1:12] cfg_spare_base,
    input logic [      NumTags-1:0] tag_readable,

    // Detections, memory port and the correction stage
    input logic       det_valid,
    input detection_t det,
    input logic       rd_cmd_ready,
    input logic       rd_beat_valid,
    input rd_beat_t   rd_beat,
    input logic       beat_drop,
    input logic       info_ready,
    input logic       beat_ready
);

  localparam int unsigned OwedWidth = 10;

  // Hold reset in the first cycle
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // DUT ports
  logic                                 det_ready;
  logic                                 rd_cmd_valid;
  rd_cmd_t                              rd_cmd;
  logic                                 rd_beat_ready;
  logic                                 info_valid;
  scaled_detection_t                    info_detection;
  logic              [            31:0] info_step;
  logic                                 beat_valid;
  logic              [AxiDataWidth-1:0] beat_data;

  hr_angle_gather u_gather (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .cfg_tx_count    (cfg_tx_count),
      .cfg_log2_doppler(cfg_log2_doppler),
      .cfg_reciprocal  (cfg_reciprocal),
      .cfg_cube_base   (cfg_cube_base),
      .cfg_spare_base  (cfg_spare_base),
      .tag_readable    (tag_readable),
      .det_valid       (det_valid),
      .det_ready       (det_ready),
      .det             (det),
      .rd_cmd_valid    (rd_cmd_valid),
      .rd_cmd_ready    (rd_cmd_ready),
      .rd_cmd          (rd_cmd),
      .rd_beat_valid   (rd_beat_valid),
      .rd_beat_ready   (rd_beat_ready),
      .rd_beat         (rd_beat),
      .info_valid      (info_valid),
      .info_ready      (info_ready),
      .info_detection  (info_detection),
      .info_step       (info_step),
      .beat_valid      (beat_valid),
      .beat_ready      (beat_ready),
      .beat_data       (beat_data)
  );

  // Count the beats the memory still owes
  // The angle engine hides commands from the port during an abort, and the port drops the beats
  // that return then, so an abort only lowers the count.
  logic [OwedWidth-1:0] owed_q;
  logic                 clear_q;
  logic                 command_fire;

  assign command_fire = rd_cmd_valid && rd_cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q  <= '0;
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear;
      if (clear) begin
        owed_q <= owed_q - OwedWidth'(beat_drop && owed_q != '0);
      end else begin
        owed_q <= owed_q + (command_fire ? OwedWidth'(rd_cmd.beats_minus_one) + 1'b1 : '0) -
            OwedWidth'(rd_beat_valid && rd_beat_ready);
      end
    end
  end

  // Keep the descriptor within the build and the memory within its reads
  // An abort ends only once the port has no read outstanding.
  always_comb begin
    assume (cfg_tx_count != '0 && 32'(cfg_tx_count) <= TxMax);
    assume (!rd_beat_valid || (owed_q != '0 && !clear));
    if (clear_q && !clear) begin
      assume (owed_q == '0);
    end
  end

  // Take every beat the port offers
  always_comb begin
    if (rst_n) begin
      assert (!rd_beat_valid || rd_beat_ready);
    end
  end

  // Tie the credits to the beats held, owed and still to be asked for
  // These invariants make the property k-inductive. They read the gather's issue stage and the
  // counts of its beat FIFO and that FIFO's prefetch stage.
  logic                 settled_q;
  logic [OwedWidth-1:0] unissued;

  always_ff @(posedge clk) begin
    settled_q <= rst_n;
  end

  always_comb begin
    unique case (u_gather.issue_q)
      2'd1: unissued = OwedWidth'(u_gather.beats_s5_q);
      2'd2: unissued = OwedWidth'(u_gather.second_beats_s5);
      default: unissued = '0;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      assert (u_gather.issue_q != 2'd3);
      assert (u_gather.issue_q == '0 || u_gather.valid_s5_q);
      assert (!u_gather.valid_s5_q || (u_gather.first_beats_s5_q != '0 &&
                                        u_gather.first_beats_s5_q <= u_gather.beats_s5_q));
      assert (u_gather.issue_q != 2'd2 || u_gather.second_beats_s5 != '0);
      assert (32'(u_gather.u_beat_fifo.g_ram.u_fifo.count_q) ==
              32'(u_gather.u_beat_fifo.g_ram.u_fifo.stored_q) +
              32'(u_gather.u_beat_fifo.g_ram.u_fifo.read_pending_q) +
              32'(u_gather.u_beat_fifo.g_ram.u_fifo.u_prefetch.count_q));
      assert (32'(u_gather.u_beat_fifo.g_ram.u_fifo.count_q) <= BeatFifoDepth);
      assert (32'(u_gather.u_beat_fifo.g_ram.u_fifo.u_prefetch.count_q) +
              32'(u_gather.u_beat_fifo.g_ram.u_fifo.read_pending_q) <= 4);
      assert (u_gather.u_beat_fifo.g_ram.u_fifo.u_prefetch.pop_valid_q ==
              (u_gather.u_beat_fifo.g_ram.u_fifo.u_prefetch.count_q != '0));
      assert (u_gather.u_beat_fifo.g_ram.u_fifo.u_prefetch.push_ready_q ||
              u_gather.u_beat_fifo.g_ram.u_fifo.u_prefetch.count_q == 3'd4 ||
              (u_gather.u_beat_fifo.g_ram.u_fifo.u_prefetch.count_q == '0 &&
               !u_gather.u_beat_fifo.g_ram.u_fifo.read_pending_q));
      assert (u_gather.u_beat_fifo.g_ram.u_fifo.count_q != 8'(BeatFifoDepth) ||
              !u_gather.u_beat_fifo.g_ram.u_fifo.push_ready_q);
      assert (u_gather.u_beat_fifo.g_ram.u_fifo.push_ready_q ||
              u_gather.u_beat_fifo.g_ram.u_fifo.count_q == 8'(BeatFifoDepth) ||
              (u_gather.u_beat_fifo.g_ram.u_fifo.count_q == '0 && (clear_q || !settled_q)));
      if (!clear_q || owed_q == '0) begin
        assert (32'(u_gather.credit_q) + 32'(u_gather.u_beat_fifo.g_ram.u_fifo.count_q) +
                32'(owed_q) + 32'(unissued) == BeatFifoDepth);
      end
    end
  end

`ifdef HR_FORMAL_COVER
  // Reach a beat taken and a second read command of one detection
  always_comb begin
    cover (rst_n && rd_beat_valid && rd_beat_ready);
    cover (rst_n && rd_cmd_valid && rd_cmd_ready && u_gather.issue_q == 2'd2);
  end
`endif

endmodule
