// CFAR map read sequencer

module hr_cfar_reader
  import hr_pkg::*;
  import hr_cfar_pkg::*;
#(
    parameter int unsigned MAP_CELLS_MAX = 65536,
    parameter int unsigned BUNDLE_DEPTH = 4,
    parameter int unsigned PRE_DEPTH = 2,
    localparam int unsigned BankAddrWidth = $clog2(MAP_CELLS_MAX / GroupBins),
    localparam int unsigned BundleCountWidth = $clog2(BUNDLE_DEPTH + 1),
    localparam int unsigned PreCountWidth = $clog2(PRE_DEPTH + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          clear,
    input  logic    [   Log2LenWidth-1:0] cfg_log2_doppler,
    input  logic    [GroupCountWidth-1:0] cfg_groups,
    input  logic    [                2:0] cfg_guard_doppler,
    input  logic    [                2:0] cfg_train_doppler_log2,
    input  logic    [GroupCountWidth-1:0] groups_done,
    input  logic                          bundle_pop,
    input  logic                          pre_pop,
    input  logic                          write_busy,
    output logic                          read_enable,
    output logic    [  BankAddrWidth-1:0] read_address,
    input  column_t                       read_data,
    output logic    [    BundleLanes-1:0] bundle_push,
    output logic    [       PreLanes-1:0] pre_push,
    output column_t                       push_data,
    output logic                          sum_valid,
    output logic                          sum_load,
    output logic                          sum_subtract,
    output logic                          sum_emit,
    output logic                          active
);

  localparam int unsigned IndexWidth = 6;
  localparam int unsigned SignedGroupWidth = GroupCountWidth + 1;

  typedef enum logic [1:0] {
    PhaseIdle   = 2'd0,
    PhasePre    = 2'd1,
    PhaseBundle = 2'd2,
    PhaseSum    = 2'd3
  } phase_e;

  // Sequencer state
  phase_e                            phase_q;
  logic       [ GroupCountWidth-1:0] group_q;
  logic       [    DopplerWidth-1:0] doppler_q;
  logic       [      IndexWidth-1:0] index_q;
  logic       [BundleCountWidth-1:0] bundle_credit_q;
  logic       [   PreCountWidth-1:0] pre_credit_q;

  // Current operation
  logic                              op_valid;
  read_op_t                          op;
  logic       [SignedGroupWidth-1:0] op_group;
  logic       [    DopplerWidth-1:0] op_doppler;
  logic                              op_gate;
  logic                              op_last;
  logic                              advance;

  // Issue and return stages
  logic                              issue_valid_q;
  read_op_t                          issue_op_q;
  logic       [   BankAddrWidth-1:0] issue_address_q;
  logic                              issue_fire;
  logic                              return_valid_q;
  read_op_t                          return_op_q;
  logic                              data_valid_q;
  read_kind_e                        data_kind_q;
  logic       [                 2:0] data_lane_q;
  logic                              data_load_q;
  logic                              data_subtract_q;
  logic                              data_emit_q;
  column_t                           data_q;

  // Frame shape
  logic       [    DopplerWidth-1:0] doppler_last;
  logic       [    DopplerWidth-1:0] train_doppler;
  logic       [    DopplerWidth-1:0] guard_doppler;
  logic       [      IndexWidth-1:0] sum_count;
  logic       [ GroupCountWidth-1:0] last_group;
  logic       [ GroupCountWidth-1:0] groups_needed;
  logic       [ GroupCountWidth-1:0] group_plus_three;
  logic       [    MapAddrWidth-1:0] group_base;

  assign doppler_last = DopplerWidth'((9'd1 << cfg_log2_doppler) - 9'd1);
  assign train_doppler = DopplerWidth'(1) << cfg_train_doppler_log2;
  assign guard_doppler = DopplerWidth'(cfg_guard_doppler);
  assign sum_count = (doppler_q == '0) ? IndexWidth'(2 * train_doppler) : IndexWidth'(4);
  assign last_group = cfg_groups - 1'b1;
  assign group_plus_three = group_q + GroupCountWidth'(3);
  assign groups_needed = (group_plus_three > cfg_groups) ? cfg_groups : group_plus_three;

  // Choose the group and Doppler bin of the current operation
  always_comb begin
    op = '0;
    op_group = SignedGroupWidth'(group_q);
    op_doppler = doppler_q;
    op_last = 1'b0;
    op_gate = 1'b1;
    unique case (phase_q)
      PhasePre: begin
        op.kind = ReadPre;
        op.lane = 3'(index_q);
        op_group = SignedGroupWidth'(group_q) + SignedGroupWidth'(index_q) - SignedGroupWidth'(1);
        op_doppler = doppler_last;
        op_last = index_q == IndexWidth'(PreLanes - 1);
        op_gate = index_q != '0 || (pre_credit_q != PreCountWidth'(PRE_DEPTH) &&
                                    groups_done >= groups_needed);
      end
      PhaseBundle: begin
        op.kind  = ReadBundle;
        op.lane  = 3'(index_q);
        op_group = SignedGroupWidth'(group_q) + SignedGroupWidth'(index_q) - SignedGroupWidth'(2);
        op_last  = index_q == IndexWidth'(BundleLanes - 1);
        op_gate  = index_q != '0 || bundle_credit_q != BundleCountWidth'(BUNDLE_DEPTH);
      end
      PhaseSum: begin
        op.kind = ReadSum;
        op_last = index_q == sum_count - 1'b1;
        op.sum_emit = op_last;
        if (doppler_q == '0) begin
          // Fill the left window, then the right one
          op.sum_load = index_q == '0;
          if (index_q < IndexWidth'(train_doppler)) begin
            op_doppler = doppler_q - guard_doppler - train_doppler + DopplerWidth'(index_q);
          end else begin
            op_doppler = doppler_q + guard_doppler + DopplerWidth'(1) +
                DopplerWidth'(index_q) - train_doppler;
          end
        end else begin
          // Slide both windows by one bin
          unique case (index_q[1:0])
            2'd0: op_doppler = doppler_q - guard_doppler - DopplerWidth'(1);
            2'd1: op_doppler = doppler_q - guard_doppler - train_doppler - DopplerWidth'(1);
            2'd2: op_doppler = doppler_q + guard_doppler + train_doppler;
            default: op_doppler = doppler_q + guard_doppler;
          endcase
          op.sum_subtract = index_q[0];
        end
      end
      default: ;
    endcase
    op_doppler  = op_doppler & doppler_last;
    op.constant = op_group[SignedGroupWidth-1] || op_group[GroupCountWidth-1:0] >= cfg_groups;
  end

  assign op_valid = phase_q != PhaseIdle && op_gate;
  assign advance = op_valid && (!issue_valid_q || issue_fire);
  assign group_base = MapAddrWidth'(op_group[GroupCountWidth-1:0]) << cfg_log2_doppler;

  // Step through groups, Doppler bins and operations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= PhaseIdle;
      group_q   <= '0;
      doppler_q <= '0;
      index_q   <= '0;
    end else if (clear) begin
      phase_q <= PhaseIdle;
    end else if (start) begin
      phase_q   <= PhasePre;
      group_q   <= '0;
      doppler_q <= '0;
      index_q   <= '0;
    end else if (advance) begin
      if (!op_last) begin
        index_q <= index_q + 1'b1;
      end else begin
        index_q <= '0;
        unique case (phase_q)
          PhasePre: phase_q <= PhaseBundle;
          PhaseBundle: phase_q <= PhaseSum;
          default: begin
            if (doppler_q != doppler_last) begin
              phase_q   <= PhaseBundle;
              doppler_q <= doppler_q + 1'b1;
            end else if (group_q != last_group) begin
              phase_q   <= PhasePre;
              doppler_q <= '0;
              group_q   <= group_q + 1'b1;
            end else begin
              phase_q <= PhaseIdle;
            end
          end
        endcase
      end
    end
  end

  // Reserve FIFO room before a bundle or pre set starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_credit_q <= '0;
      pre_credit_q    <= '0;
    end else if (clear) begin
      bundle_credit_q <= '0;
      pre_credit_q    <= '0;
    end else begin
      bundle_credit_q <= bundle_credit_q +
          BundleCountWidth'(advance && phase_q == PhaseBundle && index_q == '0) -
          BundleCountWidth'(bundle_pop);
      pre_credit_q <= pre_credit_q +
          PreCountWidth'(advance && phase_q == PhasePre && index_q == '0) -
          PreCountWidth'(pre_pop);
    end
  end

  // Present one read per cycle, held while a map write owns the banks
  assign issue_fire = issue_valid_q && (issue_op_q.constant || !write_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q  <= 1'b0;
      return_valid_q <= 1'b0;
      data_valid_q   <= 1'b0;
    end else if (clear) begin
      issue_valid_q  <= 1'b0;
      return_valid_q <= 1'b0;
      data_valid_q   <= 1'b0;
    end else begin
      if (advance) begin
        issue_valid_q <= 1'b1;
      end else if (issue_fire) begin
        issue_valid_q <= 1'b0;
      end
      return_valid_q <= issue_fire;
      data_valid_q   <= return_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      issue_op_q      <= op;
      issue_address_q <= BankAddrWidth'(group_base | MapAddrWidth'(op_doppler));
    end
    if (issue_fire) begin
      return_op_q <= issue_op_q;
    end
  end

  assign read_enable  = issue_fire && !issue_op_q.constant;
  assign read_address = issue_address_q;

  // Register the bank outputs before they are routed
  always_ff @(posedge clk) begin
    if (return_valid_q) begin
      data_kind_q     <= return_op_q.kind;
      data_lane_q     <= return_op_q.lane;
      data_load_q     <= return_op_q.sum_load;
      data_subtract_q <= return_op_q.sum_subtract;
      data_emit_q     <= return_op_q.sum_emit;
      data_q          <= return_op_q.constant ? '1 : read_data;
    end
  end

  // Route the column to its lane or to the Doppler sums
  always_comb begin
    bundle_push = '0;
    pre_push    = '0;
    if (data_valid_q && !clear && data_kind_q == ReadBundle) begin
      bundle_push[data_lane_q] = 1'b1;
    end
    if (data_valid_q && !clear && data_kind_q == ReadPre) begin
      pre_push[data_lane_q[1:0]] = 1'b1;
    end
  end

  assign push_data    = data_q;
  assign sum_valid    = data_valid_q && !clear && data_kind_q == ReadSum;
  assign sum_load     = data_load_q;
  assign sum_subtract = data_subtract_q;
  assign sum_emit     = data_emit_q;
  assign active       = phase_q != PhaseIdle || issue_valid_q || return_valid_q || data_valid_q;

endmodule
