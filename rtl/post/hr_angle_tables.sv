// Angle engine calibration and antenna tables

module hr_angle_tables
  import hr_pkg::*;
#(
    parameter int unsigned TX_MAX = 12,
    localparam int unsigned ChannelWidth = $clog2(16 * TX_MAX)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            table_req_valid,
    output logic                            table_req_ready,
    input  table_req_t                      table_req,
    output logic                            table_rsp_valid,
    output logic       [  ApbDataWidth-1:0] table_rsp_data,
    input  logic                            cfg_bank_va_cal,
    input  logic                            cfg_bank_antenna,
    input  logic                            lookup_enable,
    input  logic       [  ChannelWidth-1:0] lookup_channel,
    output logic                            lookup_blocked,
    output cal_t                            lookup_va_cal,
    output logic                            lookup_antenna_enable,
    output logic       [  AzimuthWidth-1:0] lookup_antenna_column,
    output logic       [ElevationWidth-1:0] lookup_antenna_row
);

  localparam int unsigned Entries = 16 * TX_MAX;
  localparam int unsigned Banks = 2;
  localparam int unsigned AntennaWidth = 1 + AzimuthWidth + ElevationWidth;
  localparam int unsigned TableDepth = Banks * 2 ** ChannelWidth;

  logic                          awake_q;
  logic                          access_pending_q;
  table_req_t                    access_q;
  logic                          access_in_range;
  logic                          access_va_cal;
  logic                          access_antenna;
  logic                          access_read;
  logic                          access_write;
  logic                          read_done_q;
  logic                          read_va_cal_q;
  logic                          read_in_range_q;
  logic                          lookup_done_q;
  logic                          rsp_valid_q;
  logic       [ApbDataWidth-1:0] rsp_data_q;
  logic       [AntennaWidth-1:0] antenna_write_data;
  logic                          va_cal_read;
  logic                          antenna_read;
  logic                          va_cal_bank;
  logic                          antenna_bank;
  logic       [ChannelWidth-1:0] read_address;
  cal_t                          va_cal_read_data;
  logic       [AntennaWidth-1:0] antenna_read_data;
  cal_t                          va_cal_q;
  logic       [AntennaWidth-1:0] antenna_q;

  // Take one request at a time, none in reset
  assign table_req_ready = awake_q && !access_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q          <= 1'b0;
      access_pending_q <= 1'b0;
      read_done_q      <= 1'b0;
      lookup_done_q    <= 1'b0;
      rsp_valid_q      <= 1'b0;
    end else begin
      awake_q          <= 1'b1;
      access_pending_q <= table_req_valid && table_req_ready;
      read_done_q      <= access_pending_q && !access_q.write;
      lookup_done_q    <= lookup_enable && !lookup_blocked;
      rsp_valid_q      <= read_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (table_req_valid && table_req_ready) begin
      access_q <= table_req;
    end
  end

  // Decode the access one cycle after it is taken
  // Entries beyond the build's channel count and requests for other tables are not stored, so
  // such writes are dropped and such reads return zero.
  assign access_va_cal = access_q.table_id == TableVaCal;
  assign access_antenna = access_q.table_id == TableAntenna;
  assign access_in_range = 32'(access_q.index) < Entries && (access_va_cal || access_antenna);
  assign access_read = access_pending_q && !access_q.write && access_in_range;
  assign access_write = access_pending_q && access_q.write && access_in_range;
  assign lookup_blocked = access_pending_q && !access_q.write;
  assign antenna_write_data = {access_q.data[15], access_q.data[10:4], access_q.data[3:0]};

  // Keep both banks of a table in one RAM, the bank as the top address bit
  // A bank is read by lookups or by an access, never both in one cycle, and writes only reach
  // a bank that no frame in flight uses, so a read never meets a write in one word.
  assign va_cal_read = (access_read && access_va_cal) || (lookup_enable && !lookup_blocked);
  assign antenna_read = (access_read && access_antenna) || (lookup_enable && !lookup_blocked);
  assign va_cal_bank = lookup_blocked ? access_q.bank : cfg_bank_va_cal;
  assign antenna_bank = lookup_blocked ? access_q.bank : cfg_bank_antenna;
  assign read_address = lookup_blocked ? ChannelWidth'(access_q.index) : lookup_channel;

  hr_ram_1r1w_packed #(
      .WIDTH($bits(cal_t)),
      .DEPTH(TableDepth),
      .PACK (2)
  ) u_va_cal (
      .clk          (clk),
      .write_enable (access_write && access_va_cal),
      .write_address({access_q.bank, ChannelWidth'(access_q.index)}),
      .write_data   (access_q.data),
      .read_enable  (va_cal_read),
      .read_address ({va_cal_bank, read_address}),
      .read_data    (va_cal_read_data)
  );

  hr_ram_1r1w_packed #(
      .WIDTH(AntennaWidth),
      .DEPTH(TableDepth),
      .PACK (4)
  ) u_antenna (
      .clk          (clk),
      .write_enable (access_write && access_antenna),
      .write_address({access_q.bank, ChannelWidth'(access_q.index)}),
      .write_data   (antenna_write_data),
      .read_enable  (antenna_read),
      .read_address ({antenna_bank, read_address}),
      .read_data    (antenna_read_data)
  );

  // Register lookups for the datapath
  always_ff @(posedge clk) begin
    if (lookup_done_q) begin
      va_cal_q  <= va_cal_read_data;
      antenna_q <= antenna_read_data;
    end
  end

  assign lookup_va_cal = va_cal_q;
  assign {lookup_antenna_enable, lookup_antenna_column, lookup_antenna_row} = antenna_q;

  // Answer a read two cycles after its access
  // A write completes when it is taken and gets no answer.
  always_ff @(posedge clk) begin
    if (access_pending_q && !access_q.write) begin
      read_va_cal_q   <= access_va_cal;
      read_in_range_q <= access_read;
    end
    if (read_done_q) begin
      if (!read_in_range_q) begin
        rsp_data_q <= '0;
      end else if (read_va_cal_q) begin
        rsp_data_q <= va_cal_read_data;
      end else begin
        rsp_data_q <= {
          16'h0000, antenna_read_data[AntennaWidth-1], 4'h0, antenna_read_data[AntennaWidth-2:0]
        };
      end
    end
  end

  assign table_rsp_valid = rsp_valid_q;
  assign table_rsp_data  = rsp_data_q;

endmodule
