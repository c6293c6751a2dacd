// I2C target with 16-bit register addresses on the register bus.
module gdk_i2c_target
  import gdk_pkg::*;
#(
    parameter type req_t = gdk_reg_req_t,
    parameter type rsp_t = gdk_reg_rsp_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [I2cAddrW-1:0] dev_addr,
    input  logic                scl,
    input  logic                sda,
    output logic                sda_low,
    output req_t                reg_req,
    input  rsp_t                reg_rsp
);

  localparam int unsigned FilterSamples = 5;  // 50 ns spikes give at most four samples
  localparam int unsigned FilterCountW = $clog2(FilterSamples);
  localparam int unsigned Lines = 2;
  localparam int unsigned SclLine = 0;
  localparam int unsigned SdaLine = 1;
  localparam int unsigned BitCountW = 4;
  localparam int unsigned BitIndexW = $clog2(RegDataW);
  localparam logic [BitCountW-1:0] LastDataBit = 4'd8;
  localparam logic [BitCountW-1:0] AckBit = 4'd9;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DEVICE,
    ST_ADDR_HIGH,
    ST_ADDR_LOW,
    ST_WRITE,
    ST_READ
  } state_e;

  // PIN SYNCHRONIZERS
  logic [Lines-1:0] line_sync;

  gdk_sync_2ff #(
      .WIDTH(Lines),
      .RESET_VALUE(2'b11)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d({sda, scl}),
      .q(line_sync)
  );

  // SPIKE FILTER
  logic [Lines-1:0]                   line_level;
  logic [Lines-1:0][FilterCountW-1:0] line_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_level <= '1;
      line_count <= '0;
    end else begin
      for (int line = 0; line < Lines; line++) begin
        if (line_sync[line] == line_level[line]) begin
          line_count[line] <= '0;
        end else if (line_count[line] == FilterCountW'(FilterSamples - 1)) begin
          line_level[line] <= line_sync[line];
          line_count[line] <= '0;
        end else begin
          line_count[line] <= line_count[line] + 1'b1;
        end
      end
    end
  end

  // BUS EVENTS
  // START and STOP are taken from SDA two cycles late, because SDA may change in the same
  // cycle as the SCL falling edge and the synchronizers can skew the two by one cycle.
  logic       scl_prev;
  logic [2:0] sda_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scl_prev    <= 1'b1;
      sda_history <= '1;
    end else begin
      scl_prev    <= line_level[SclLine];
      sda_history <= {sda_history[1:0], line_level[SdaLine]};
    end
  end

  logic scl_high;
  logic scl_rise;
  logic scl_fall;
  logic start_seen;
  logic stop_seen;

  assign scl_high   = line_level[SclLine] && scl_prev;
  assign scl_rise   = line_level[SclLine] && !scl_prev;
  assign scl_fall   = !line_level[SclLine] && scl_prev;
  assign start_seen = scl_high && sda_history[2] && !sda_history[1];
  assign stop_seen  = scl_high && !sda_history[2] && sda_history[1];

  // BYTE ENGINE
  state_e                 state;
  logic   [BitCountW-1:0] bit_count;  // SCL rising edges in this byte, the ninth is the ACK
  logic   [ RegDataW-1:0] shift;
  logic   [ RegDataW-1:0] tx_byte;
  logic   [ RegDataW-1:0] addr_high;
  logic   [ RegAddrW-1:0] pointer;
  logic                   read_pending;  // response due in this cycle
  logic                   controller_ack;

  logic                   device_match;
  logic                   device_read;

  assign device_match = (shift[RegDataW-1:1] == dev_addr);
  assign device_read  = shift[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      bit_count      <= '0;
      shift          <= '0;
      tx_byte        <= '0;
      addr_high      <= '0;
      pointer        <= '0;
      read_pending   <= 1'b0;
      controller_ack <= 1'b0;
      sda_low        <= 1'b0;
      reg_req        <= '0;
    end else begin
      reg_req      <= '0;
      read_pending <= reg_req.valid && !reg_req.write;

      if (read_pending && reg_rsp.valid) begin
        tx_byte <= reg_rsp.rdata;
      end

      if (start_seen) begin
        state     <= ST_DEVICE;
        bit_count <= '0;
        sda_low   <= 1'b0;
      end else if (stop_seen) begin
        state     <= ST_IDLE;
        bit_count <= '0;
        sda_low   <= 1'b0;
      end else if (state != ST_IDLE && scl_rise) begin
        // Sample data or the controller ACK
        if (bit_count < LastDataBit) begin
          shift     <= {shift[RegDataW-2:0], line_level[SdaLine]};
          bit_count <= bit_count + 1'b1;
        end else if (bit_count == LastDataBit) begin
          bit_count <= AckBit;
          if (state == ST_READ) begin
            controller_ack <= !line_level[SdaLine];
            if (!line_level[SdaLine]) begin
              reg_req.valid <= 1'b1;
              reg_req.addr  <= pointer;
              pointer       <= pointer + 1'b1;
            end
          end
        end
      end else if (state != ST_IDLE && scl_fall) begin
        if (bit_count == LastDataBit) begin
          // Byte complete, drive our ACK or release for the controller
          unique case (state)
            ST_DEVICE: begin
              sda_low <= device_match;
              if (device_match && device_read) begin
                reg_req.valid <= 1'b1;
                reg_req.addr  <= pointer;
                pointer       <= pointer + 1'b1;
              end
            end
            ST_READ: sda_low <= 1'b0;
            default: sda_low <= 1'b1;
          endcase
        end else if (bit_count == AckBit) begin
          // ACK slot over, act on the byte
          bit_count <= '0;
          sda_low   <= 1'b0;
          unique case (state)
            ST_DEVICE: begin
              if (!device_match) begin
                state <= ST_IDLE;
              end else if (device_read) begin
                state   <= ST_READ;
                sda_low <= !tx_byte[RegDataW-1];
              end else begin
                state <= ST_ADDR_HIGH;
              end
            end
            ST_ADDR_HIGH: begin
              addr_high <= shift;
              state     <= ST_ADDR_LOW;
            end
            ST_ADDR_LOW: begin
              pointer <= {addr_high, shift};
              state   <= ST_WRITE;
            end
            ST_WRITE: begin
              reg_req.valid <= 1'b1;
              reg_req.write <= 1'b1;
              reg_req.addr  <= pointer;
              reg_req.wdata <= shift;
              pointer       <= pointer + 1'b1;
            end
            ST_READ: begin
              if (controller_ack) begin
                sda_low <= !tx_byte[RegDataW-1];
              end else begin
                state <= ST_IDLE;
              end
            end
            default: state <= ST_IDLE;
          endcase
        end else if (state == ST_READ && bit_count != '0) begin
          sda_low <= !tx_byte[BitIndexW'(RegDataW-1-bit_count)];
        end
      end
    end
  end

  // ASSERTIONS
  sda_driven_with_scl_low :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sda_low) |-> !line_level[SclLine]);

  sda_released_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_IDLE |-> !sda_low);

  request_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_req.valid |=> !reg_req.valid);

  read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req.valid && !reg_req.write |=> reg_rsp.valid);

  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp.valid |-> read_pending);

  bit_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) bit_count <= AckBit);

endmodule
