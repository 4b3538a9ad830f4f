// Flip-map bank proof harness

module acf_fm_bank_formal
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_window_mem_pkg::*;
#(
    parameter int unsigned CHECK_W = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            bank_flush_early,
    input fm_port_t       [FM_NEW_MAX-1:0] bank_port,
    input logic                            bank_clear_early,
    input logic           [ SET_SEL_W-1:0] bank_clear_slot_early,
    input logic                            bank_out_read,
    input logic           [ FM_ADDR_W-1:0] bank_out_addr,
    input logic           [ FM_ADDR_W-1:0] watch_addr
);

  logic                 started_q = 1'b0;
  logic [FM_ADDR_W-1:0] watch_q;

  // Hold the watched address for the whole trace
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    watch_q   <= watch_addr;
  end

  always_comb if (started_q) assume (watch_addr == watch_q);

  // Sum what the bank holds for the watched word: RAM word, queued and in-flight masks.
  // These invariants reach into the bank and the RAM model to make the induction hold.
  localparam int unsigned OLDER_DEPTH = FM_Q_DEPTH - 1;

  typedef logic [CHECK_W-1:0] bits_t;

  logic [FM_Q_COUNT_W-1:0] older_count;
  bits_t                   held_sum;
  logic                    order_ok;
  logic                    inflight_ok;
  logic                    read_ok;

  always_comb begin
    int unsigned index;
    older_count = dut.occupancy_q != '0 ? dut.occupancy_q - 1'b1 : '0;
    held_sum = '0;
    order_ok = dut.older_head_q < FM_Q_IDX_W'(OLDER_DEPTH);
    if (dut.occupancy_q != '0) begin
      if (dut.newest_addr_q == watch_addr) held_sum = held_sum ^ bits_t'(dut.newest_mask_q);
      if (dut.newest_addr_q != checker_inst.model_q[older_count[FM_Q_IDX_W-1:0]]) order_ok = 1'b0;
    end
    for (int age = 0; age < OLDER_DEPTH; age++) begin
      index = (int'(dut.older_head_q) + age) % OLDER_DEPTH;
      if (FM_Q_COUNT_W'(age) < older_count) begin
        if (dut.older_addr_q[index] == watch_addr) held_sum = held_sum ^ bits_t'(dut.older_mask_q[index]);
        if (dut.older_addr_q[index] != checker_inst.model_q[age]) order_ok = 1'b0;
      end
    end
    if (dut.inflight_valid_q && dut.inflight_addr_q == watch_addr) begin
      held_sum = held_sum ^ bits_t'(dut.inflight_mask_q);
    end
    if (dut.tag_q[watch_addr] && !(dut.inflight_valid_q && dut.inflight_addr_q == watch_addr
                                   && dut.inflight_held_q)) begin
      held_sum = held_sum ^ bits_t'(dut.u_ram.mem[watch_addr]);
    end
  end

  assign inflight_ok = !dut.inflight_valid_q || dut.inflight_addr_q == checker_inst.inflight_q;
  assign read_ok = !(dut.inflight_valid_q && !dut.inflight_held_q && dut.inflight_addr_q == watch_addr)
      || dut.u_ram.live_rdata == dut.u_ram.mem[watch_addr];

  always_comb begin
    if (rst_n && started_q) begin
      assert (order_ok);
      assert (inflight_ok);
      assert (read_ok);
      assert (int'(watch_addr) >= FM_WORDS || held_sum == checker_inst.shadow_q[0]);
    end
  end

  fm_queue_state_t                bank_state;
  logic                           bank_out_tag;
  logic            [FM_SEG_W-1:0] bank_out_forward;
  logic            [FM_SEG_W-1:0] bank_ram_rdata;
  logic                           bank_inflight;
  logic                           bank_ram_en;
  logic                           bank_ram_we;
  logic            [FM_ADDR_W-1:0] bank_ram_addr;

  acf_fm_bank dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bank_flush_early(bank_flush_early),
      .bank_port       (bank_port),
      .bank_clear_early     (bank_clear_early),
      .bank_clear_slot_early(bank_clear_slot_early),
      .bank_out_read   (bank_out_read),
      .bank_out_addr   (bank_out_addr),
      .bank_state      (bank_state),
      .bank_out_tag    (bank_out_tag),
      .bank_out_forward(bank_out_forward),
      .bank_ram_rdata  (bank_ram_rdata),
      .bank_inflight   (bank_inflight),
      .bank_ram_en     (bank_ram_en),
      .bank_ram_we     (bank_ram_we),
      .bank_ram_addr   (bank_ram_addr)
  );

  acf_fm_bank_chk #(
      .WATCH_ALL(1'b0),
      .CHECK_W  (CHECK_W)
  ) checker_inst (
      .clk             (clk),
      .rst_n           (rst_n),
      .bank_flush      (dut.flush_q),
      .bank_port       (bank_port),
      .bank_clear      (dut.clear_q),
      .bank_clear_slot (dut.clear_slot_q),
      .bank_out_read   (bank_out_read),
      .bank_out_addr   (bank_out_addr),
      .bank_state      (bank_state),
      .bank_out_tag    (bank_out_tag),
      .bank_out_forward(bank_out_forward),
      .bank_ram_rdata  (bank_ram_rdata),
      .bank_inflight   (bank_inflight),
      .bank_ram_en     (bank_ram_en),
      .bank_ram_we     (bank_ram_we),
      .bank_ram_addr   (bank_ram_addr),
      .watch_addr      (watch_addr)
  );

endmodule
