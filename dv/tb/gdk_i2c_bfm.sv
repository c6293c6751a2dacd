interface gdk_i2c_if (
    input logic clk
);
  logic scl_low;  // controller pulls SCL low
  logic sda_low;  // controller pulls SDA low
  logic target_sda_low;
  logic scl;
  logic sda;

  assign scl = !scl_low;
  assign sda = !(sda_low || target_sda_low);
endinterface

package gdk_i2c_bfm_pkg;

  typedef enum {
    I2C_STANDARD,
    I2C_FAST,
    I2C_FAST_PLUS
  } gdk_i2c_rate_e;

  class gdk_i2c_bfm;
    virtual gdk_i2c_if vif;

    // SCL timing in core cycles
    int unsigned low_cycles;
    int unsigned high_cycles;
    int unsigned setup_cycles;  // SDA settles this long before SCL rises
    int unsigned valid_cycles;  // target data due this long after SCL falls
    int unsigned hold_cycles;  // SDA changes this long after SCL falls, 0 for as late as allowed
    int unsigned spike_cycles;  // longest glitch injected in every bit, 0 for none

    bit check_ack;
    bit last_acked;
    int unsigned missing_acks;
    int unsigned errors;
    int unsigned checks;

    protected bit started;
    protected bit fresh_start;

    function new(virtual gdk_i2c_if vif);
      this.vif = vif;
      vif.scl_low = 1'b0;
      vif.sda_low = 1'b0;
      check_ack = 1'b1;
      spike_cycles = 0;
      hold_cycles = 0;
      set_rate(I2C_STANDARD);
    endfunction

    function void set_rate(gdk_i2c_rate_e rate);
      case (rate)
        I2C_FAST: begin
          low_cycles   = 110;
          high_cycles  = 90;
          setup_cycles = 8;
          valid_cycles = 72;
        end
        I2C_FAST_PLUS: begin
          low_cycles   = 45;
          high_cycles  = 35;
          setup_cycles = 4;
          valid_cycles = 36;
        end
        default: begin
          low_cycles   = 400;
          high_cycles  = 400;
          setup_cycles = 20;
          valid_cycles = 276;
        end
      endcase
    endfunction

    // LINE PRIMITIVES
    task automatic wait_cycles(int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    task automatic drive_scl(bit level);
      @(posedge vif.clk);
      vif.scl_low <= !level;
    endtask

    task automatic drive_sda(bit level);
      @(posedge vif.clk);
      vif.sda_low <= !level;
    endtask

    // Inverts our own drive of one line for a few cycles
    task automatic spike(bit on_sda, int unsigned length);
      @(posedge vif.clk);
      if (on_sda) vif.sda_low <= !vif.sda_low;
      else vif.scl_low <= !vif.scl_low;
      wait_cycles(length);
      if (on_sda) vif.sda_low <= !vif.sda_low;
      else vif.scl_low <= !vif.scl_low;
    endtask

    protected function int unsigned spike_length();
      return (spike_cycles == 0) ? 0 : $urandom_range(spike_cycles, 1);
    endfunction

    // SCL low phase, with an optional spike on SCL in its middle
    protected task automatic low_phase(int unsigned cycles);
      int unsigned length = spike_length();
      int unsigned lead_in = (cycles - length) / 2;
      if (length == 0 || cycles < length + 8) begin
        wait_cycles(cycles);
      end else begin
        wait_cycles(lead_in - 1);
        spike(1'b0, length);
        wait_cycles(cycles - lead_in - length);
      end
    endtask

    // BITS
    // A bit starts on the edge that pulled SCL low and ends by pulling it low again
    task automatic send_bit(bit value);
      int unsigned sda_spike = spike_length();
      int unsigned scl_spike = spike_length();
      if (hold_cycles == 0) begin
        low_phase(low_cycles - setup_cycles - 1);
        drive_sda(value);
        wait_cycles(setup_cycles - 1);
      end else begin
        wait_cycles(hold_cycles - 1);
        drive_sda(value);
        low_phase(low_cycles - hold_cycles - 1);
      end
      drive_scl(1'b1);
      if (sda_spike == 0) begin
        wait_cycles(high_cycles - 1);
      end else begin
        wait_cycles(high_cycles / 3);
        spike(1'b1, sda_spike);
        wait_cycles(high_cycles / 3);
        spike(1'b0, scl_spike);
        wait_cycles(high_cycles - 2 * (high_cycles / 3) - sda_spike - scl_spike - 3);
      end
      drive_scl(1'b0);
    endtask

    task automatic receive_bit(output bit value);
      int unsigned scl_spike = spike_length();
      bit early;
      bit at_rise;
      bit late;
      drive_sda(1'b1);
      low_phase(valid_cycles - 1);
      early = vif.sda;
      wait_cycles(low_cycles - valid_cycles - 1);
      drive_scl(1'b1);
      at_rise = vif.sda;
      if (scl_spike == 0) begin
        wait_cycles(high_cycles - 1);
      end else begin
        wait_cycles(high_cycles / 2);
        spike(1'b0, scl_spike);
        wait_cycles(high_cycles - high_cycles / 2 - scl_spike - 2);
      end
      late = vif.sda;
      drive_scl(1'b0);
      checks++;
      if (early != at_rise || late != at_rise) begin
        errors++;
        $error("I2C: SDA from the target not stable across SCL high (%0b %0b %0b)", early, at_rise,
               late);
      end
      value = at_rise;
    endtask

    // CONDITIONS
    task automatic start_condition();
      if (fresh_start) return;
      if (started) begin
        low_phase(low_cycles - setup_cycles - 1);
        drive_sda(1'b1);
        wait_cycles(setup_cycles - 1);
        drive_scl(1'b1);
        wait_cycles(high_cycles - 1);
      end
      drive_sda(1'b0);
      wait_cycles(high_cycles - 1);
      drive_scl(1'b0);
      started = 1'b1;
      fresh_start = 1'b1;
    endtask

    task automatic stop_condition();
      low_phase(low_cycles - setup_cycles - 1);
      drive_sda(1'b0);
      wait_cycles(setup_cycles - 1);
      drive_scl(1'b1);
      wait_cycles(high_cycles - 1);
      drive_sda(1'b1);
      wait_cycles(low_cycles);
      started = 1'b0;
      fresh_start = 1'b0;
    endtask

    // BYTES
    task automatic send_byte(logic [7:0] value, output bit acked);
      bit sda_level;
      fresh_start = 1'b0;
      for (int index = 7; index >= 0; index--) begin
        send_bit(value[index]);
      end
      receive_bit(sda_level);
      acked = !sda_level;
      if (!acked && check_ack) begin
        missing_acks++;
        errors++;
        $error("I2C: no ACK for byte %02h", value);
      end
    endtask

    task automatic receive_byte(bit ack, output logic [7:0] value);
      bit sda_level;
      fresh_start = 1'b0;
      for (int index = 7; index >= 0; index--) begin
        receive_bit(sda_level);
        value[index] = sda_level;
      end
      send_bit(!ack);
    endtask

    // TRANSFERS
    task automatic write(logic [6:0] dev, logic [15:0] reg_addr, logic [7:0] data[$]);
      bit acked;
      start_condition();
      send_byte({dev, 1'b0}, acked);
      last_acked = acked;
      if (acked) begin
        send_byte(reg_addr[15:8], acked);
        last_acked &= acked;
        send_byte(reg_addr[7:0], acked);
        last_acked &= acked;
        foreach (data[index]) begin
          send_byte(data[index], acked);
          last_acked &= acked;
        end
      end
      stop_condition();
    endtask

    task automatic read(logic [6:0] dev, logic [15:0] reg_addr, int unsigned count,
                        output logic [7:0] data[$]);
      bit acked;
      data = {};
      start_condition();
      send_byte({dev, 1'b0}, acked);
      last_acked = acked;
      if (acked) begin
        send_byte(reg_addr[15:8], acked);
        last_acked &= acked;
        send_byte(reg_addr[7:0], acked);
        last_acked &= acked;
        start_condition();
        read_bytes(dev, count, data);
      end else begin
        stop_condition();
      end
    endtask

    // Read at the target's current address pointer
    task automatic read_current(logic [6:0] dev, int unsigned count, output logic [7:0] data[$]);
      data = {};
      last_acked = 1'b1;
      start_condition();
      read_bytes(dev, count, data);
    endtask

    protected task automatic read_bytes(logic [6:0] dev, int unsigned count,
                                        output logic [7:0] data[$]);
      bit acked;
      logic [7:0] value;
      data = {};
      send_byte({dev, 1'b1}, acked);
      last_acked &= acked;
      if (acked) begin
        for (int unsigned index = 0; index < count; index++) begin
          receive_byte(index + 1 < count, value);
          data.push_back(value);
        end
      end
      stop_condition();
    endtask

    // Address phase, part of a data byte, then a START or a STOP in place of the next bit.
    // After a START the bus stays ours and the next transfer continues from it.
    task automatic bus_error(logic [6:0] dev, logic [15:0] reg_addr, logic [7:0] value,
                             int unsigned bits, bit use_stop);
      bit acked;
      start_condition();
      send_byte({dev, 1'b0}, acked);
      send_byte(reg_addr[15:8], acked);
      send_byte(reg_addr[7:0], acked);
      for (int unsigned index = 0; index < bits; index++) begin
        send_bit(value[7-index]);
      end
      if (use_stop) begin
        stop_condition();
      end else begin
        fresh_start = 1'b0;
        start_condition();
      end
    endtask

  endclass

endpackage
