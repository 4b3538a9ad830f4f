// Receive soft reset scenarios

package acf_tb_srst_pkg;

  timeunit 1ns; timeprecision 10ps;

  import acf_pkg::*;
  import acf_tb_pkg::*;
  import acf_tb_rx_pkg::*;
  import acf_tb_gcl_pkg::SQUARE_SIDE;
  import acf_tb_gcl_pkg::SQUARE_FIRST_ROW;

  // Access kinds, kept as int because the solver of Verilator 5.052 mishandles enums
  localparam int ACCESS_CTRL_SET = 0;
  localparam int ACCESS_CTRL_CLEAR = 1;
  localparam int ACCESS_CTRL_MASKED = 2;
  localparam int ACCESS_CTRL_KEEP = 3;
  localparam int ACCESS_CTRL_READ = 4;
  localparam int ACCESS_RX_CFG_WRITE = 5;
  localparam int ACCESS_TX_CFG_WRITE = 6;
  localparam int ACCESS_ALIGN_CFG_WRITE = 7;
  localparam int ACCESS_IRQ_MASK_WRITE = 8;
  localparam int ACCESS_IRQ_STATUS_WRITE = 9;
  localparam int ACCESS_LINE_CFG_WRITE = 10;
  localparam int ACCESS_UNMAPPED_WRITE = 11;
  localparam int ACCESS_UNMAPPED_READ = 12;
  localparam int ACCESS_COUNTER_READ = 13;
  localparam int ACCESS_STATUS_READ = 14;
  localparam int ACCESS_REGISTER_READ = 15;
  localparam int ACCESS_KINDS = 16;
  localparam string ACCESS_NAMES[ACCESS_KINDS] = '{
      "CTRL set", "CTRL clear", "CTRL without byte 0", "CTRL kept", "CTRL read", "RX_CFG kept",
      "TX_CFG kept", "ALIGN_CFG kept", "IRQ_MASK", "IRQ_STATUS", "LINE_CFG kept", "unmapped write",
      "unmapped read", "counter read", "STATUS read", "register read"
  };

  localparam int GAP_MAX = 3;
  // Cycle of D(f, 319) against the cycle c of the CTRL write
  localparam int OFFSET_FIRST = -1;
  localparam int OFFSET_LAST = 2;
  localparam int OFFSETS = OFFSET_LAST - OFFSET_FIRST + 1;
  localparam int HOLD_MIN = 60;
  localparam int HOLD_MAX = 400;
  localparam int REPEAT_HOLD_MIN = 20;
  localparam int REPEAT_HOLD_MAX = 120;

  // Unmapped addresses, most of which a partial decode would take for CTRL
  localparam logic [11:0] UNMAPPED_ADDRESSES[10] = '{
      12'h005, 12'h006, 12'h007, 12'h084, 12'h104, 12'h204, 12'h404, 12'h804, 12'h02C, 12'h05C
  };
  localparam logic [11:0] RECEIVE_COUNTERS[9] = '{
      REG_CORR_ONES, REG_CORR_ZEROS, REG_UNCORR, REG_DEFERRED, REG_RX_FRAMES, REG_BEI_ACC,
      REG_GCC_DROP, REG_LOF_EVENTS, REG_PRBS_ERR
  };
  localparam logic [11:0] READ_REGISTERS[7] = '{
      REG_ID, REG_IRQ_STATUS, REG_IRQ_MASK, REG_RX_CFG, REG_TX_CFG, REG_ALIGN_CFG, REG_LINE_CFG
  };
  // T above 8 and N_LOCK below 2 read back as written and act as the reset values
  localparam logic [3:0] ALIGN_T_KEPT[4] = '{4'd10, 4'd11, 4'd14, 4'd15};
  localparam logic [3:0] ALIGN_N_LOCK_KEPT[3] = '{4'd0, 4'd1, 4'd2};
  // IRQ_STATUS bits decided by frame records, which the random writes leave alone
  localparam logic [31:0] IRQ_FRAME_BITS = 32'h0000_02C0;

  // One APB access in a sequence, with the idle cycles ahead of its setup phase
  typedef struct {
    int kind;
    int gap;
    bit noise;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
    logic [2:0] prot;
  } srst_plan_t;

  // One APB access that did not change RX_SRST, drawn for the register state of its cycle
  class acf_tb_srst_access;
    rand int kind;
    rand int kind_roll;
    rand int gap;
    rand int gap_roll;
    rand int pick;
    rand logic [3:0] strobe;
    rand bit noise;
    rand bit srst_bit;

    // State that the draw depends on, and fields imposed by a test, or -1
    bit rx_srst;
    bit allow_set;
    bit allow_keep;
    bit prbs_on;
    int window;
    int chan;
    int forced_kind;
    int forced_gap;
    int forced_bit;

    // Filled in post_randomize
    srst_plan_t plan;
    int masked_state;
    acf_tb_random payload;

    // Most often back to back, otherwise up to a few idle cycles
    constraint c_gap {
      gap inside {[0 : GAP_MAX]};
      gap_roll inside {[0 : 99]};
      (gap_roll < 50) -> gap == 0;
    }

    // Favour the CTRL accesses and the reads, and set RX_SRST only where a test allows it
    constraint c_kind {
      kind inside {[ACCESS_CTRL_SET : ACCESS_KINDS - 1]};
      kind_roll inside {[0 : 99]};
      (forced_kind >= 0) -> kind == forced_kind;
      (forced_kind < 0) -> kind != ACCESS_CTRL_CLEAR;
      (forced_kind < 0 && allow_set && kind_roll >= 85) -> kind == ACCESS_CTRL_SET;
      (forced_kind < 0 && (!allow_set || kind_roll < 85)) -> kind != ACCESS_CTRL_SET;
      (forced_kind < 0 && kind_roll < 40) ->
          kind inside {ACCESS_CTRL_MASKED, ACCESS_CTRL_KEEP, ACCESS_CTRL_READ};
      (forced_kind < 0 && kind_roll >= 40 && kind_roll < 60) ->
          kind inside {ACCESS_COUNTER_READ, ACCESS_STATUS_READ, ACCESS_REGISTER_READ};
      (forced_kind < 0 && !allow_keep) -> kind != ACCESS_CTRL_KEEP;
      (kind == ACCESS_LINE_CFG_WRITE) -> prbs_on;
      (kind == ACCESS_RX_CFG_WRITE) -> window inside {2, 3, 6};
    }

    constraint c_forced {
      (forced_gap >= 0) -> gap == forced_gap;
      (forced_bit == 0) -> !srst_bit;
      (forced_bit == 1) -> srst_bit;
    }

    // Reads carry no strobe, and a write without byte 0 never reaches RX_SRST
    constraint c_strobe {
      (kind inside {ACCESS_CTRL_READ, ACCESS_UNMAPPED_READ, ACCESS_COUNTER_READ,
                    ACCESS_STATUS_READ, ACCESS_REGISTER_READ}) -> strobe == 4'h0;
      (kind == ACCESS_CTRL_MASKED) -> !strobe[0];
      (kind inside {ACCESS_CTRL_SET, ACCESS_CTRL_CLEAR, ACCESS_CTRL_KEEP}) -> strobe[0];
    }

    constraint c_pick {pick inside {[0 : 1023]};}

    covergroup access_cg;
      coverpoint kind {bins kind[] = {[0 : ACCESS_KINDS - 1]};}
      coverpoint gap {bins gap[] = {[0 : GAP_MAX]};}
      coverpoint rx_srst;
      coverpoint masked_state {bins state[] = {[0 : 3]};}
      kind_state: cross kind, rx_srst;
    endgroup

    function new(int seed);
      payload = new(seed * 17 + 9);
      rx_srst = 1'b0;
      allow_set = 1'b0;
      allow_keep = 1'b1;
      prbs_on = 1'b0;
      window = 2;
      chan = 0;
      forced_kind = -1;
      forced_gap = -1;
      forced_bit = -1;
      access_cg = new();
      this.srandom(seed);
    endfunction

    // Fill the address and data of the drawn kind
    function void post_randomize();
      logic [31:0] data;
      data = payload.next();
      plan.kind = kind;
      plan.gap = gap;
      plan.noise = noise;
      plan.strobe = strobe;
      plan.prot = 3'(payload.next());
      plan.write = 1'b1;
      plan.addr = REG_CTRL;
      case (kind)
        ACCESS_CTRL_SET: data[1:0] = 2'b10;
        ACCESS_CTRL_CLEAR: data[1:0] = 2'b00;
        ACCESS_CTRL_MASKED: data[1] = srst_bit;
        ACCESS_CTRL_KEEP: data[1:0] = {rx_srst, 1'b0};
        ACCESS_CTRL_READ: begin
          plan.write = 1'b0;
          data[1] = 1'b1;
        end
        ACCESS_RX_CFG_WRITE: begin
          plan.addr = REG_RX_CFG;
          data[3:0] = {1'b0, window == 6 && pick[0] ? 3'd7 : 3'(window)};
        end
        ACCESS_TX_CFG_WRITE: begin
          plan.addr = REG_TX_CFG;
          data[2:0] = {1'b0, chan == CHAN_4X100 && pick[0] ? 2'(CHAN_4X100) : 2'(CHAN_RSVD)};
        end
        ACCESS_ALIGN_CFG_WRITE: begin
          plan.addr = REG_ALIGN_CFG;
          data[3:0] = ALIGN_T_KEPT[pick%4];
          data[11:8] = ALIGN_N_LOCK_KEPT[pick%3];
          data[19:16] = 4'd4;
        end
        ACCESS_IRQ_MASK_WRITE: begin
          plan.addr = REG_IRQ_MASK;
          data[1] = 1'b1;
        end
        ACCESS_IRQ_STATUS_WRITE: begin
          plan.addr = REG_IRQ_STATUS;
          data = (data & ~IRQ_FRAME_BITS) | 32'h2;
        end
        ACCESS_LINE_CFG_WRITE: begin
          plan.addr = REG_LINE_CFG;
          data[5:0] = 6'(1 << LINE_PRBS_CHK);
        end
        ACCESS_UNMAPPED_WRITE, ACCESS_UNMAPPED_READ: begin
          plan.write = kind == ACCESS_UNMAPPED_WRITE;
          plan.addr = UNMAPPED_ADDRESSES[pick%$size(UNMAPPED_ADDRESSES)];
          data[1] = 1'b1;
        end
        ACCESS_COUNTER_READ: begin
          plan.write = 1'b0;
          plan.addr = RECEIVE_COUNTERS[pick%($size(RECEIVE_COUNTERS) - (prbs_on ? 0 : 1))];
        end
        ACCESS_STATUS_READ: begin
          plan.write = 1'b0;
          plan.addr = REG_STATUS;
        end
        default: begin
          plan.write = 1'b0;
          plan.addr = READ_REGISTERS[pick%$size(READ_REGISTERS)];
          if (plan.addr == REG_LINE_CFG && !prbs_on) plan.addr = REG_ID;
        end
      endcase
      plan.data = data;
      masked_state = kind == ACCESS_CTRL_MASKED ? int'({rx_srst, srst_bit}) : -1;
      access_cg.sample();
    endfunction
  endclass

  // Placement of one set and clear of RX_SRST and of the accesses around them
  class acf_tb_srst_step;
    rand int offset;
    rand int leading;
    rand int trailing;
    rand int hold;
    rand int clear_leading;
    rand int clear_trailing;
    rand int settle_frames;
    int step;

    constraint c_offset {offset inside {[OFFSET_FIRST : OFFSET_LAST]};}
    constraint c_accesses {
      leading inside {[1 : 6]};
      trailing inside {[1 : 6]};
      clear_leading inside {[0 : 4]};
      clear_trailing inside {[1 : 5]};
    }
    constraint c_hold {hold inside {[HOLD_MIN : HOLD_MAX]};}
    constraint c_settle {settle_frames inside {[1 : 2]};}

    covergroup step_cg;
      coverpoint offset {bins offset[] = {[OFFSET_FIRST : OFFSET_LAST]};}
      coverpoint hold {bins short = {[HOLD_MIN : 120]}; bins long = {[121 : HOLD_MAX]};}
      coverpoint leading {bins one = {1}; bins more = {[2 : 6]};}
    endgroup

    function new(int seed);
      step = 0;
      step_cg = new();
      this.srandom(seed);
    endfunction

    function void post_randomize();
      step++;
      step_cg.sample();
    endfunction

    function string describe();
      return $sformatf(
          "soft reset step %0d: D(f, 319) = c %s %0d, %0d accesses before and %0d after the setting write, held %0d cycles, %0d accesses before and %0d after the clearing write",
          step, offset < 0 ? "-" : "+", offset < 0 ? -offset : offset, leading, trailing, hold,
          clear_leading, clear_trailing);
    endfunction
  endclass

  // Squares on the transmitted frames, which leave uncorrectable codewords in the frames
  // they hit, by transmit frame counter
  class acf_tb_srst_damage;
    rand int percent;
    rand int squares;
    int frames;
    row_burst_t bursts[$];
    acf_tb_random payload;

    constraint c_percent {percent inside {[50 : 100]};}
    constraint c_squares {squares inside {[1 : 3]};}

    function new(int seed, int frame_count);
      frames = frame_count;
      payload = new(seed * 23 + 1);
      this.srandom(seed);
    endfunction

    // Place the squares clear of the overhead rows
    function void post_randomize();
      bursts.delete();
      for (int f = 0; f < frames; f++) begin
        if (!payload.percent(percent)) continue;
        for (int s = 0; s < squares; s++) begin
          int row;
          int column;
          row = SQUARE_FIRST_ROW + payload.below(ROW_W - SQUARE_FIRST_ROW - SQUARE_SIDE);
          column = payload.below(ROW_INFO_W - SQUARE_SIDE);
          for (int r = row; r < row + SQUARE_SIDE; r++)
            bursts.push_back('{frame_counter: f, row: r, column: column, length: SQUARE_SIDE});
        end
      end
    endfunction
  endclass

endpackage
