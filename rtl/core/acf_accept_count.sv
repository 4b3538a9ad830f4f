// Acceptance counts of one queue family

module acf_accept_count
  import acf_pkg::*;
  import acf_core_pkg::*;
  import acf_upd_path_pkg::*;
#(
    parameter int unsigned QUEUE_W  = 7,
    parameter int unsigned TARGET_W = 4
) (
    input  logic [LANES-1:0]                  lane_accept,
    input  logic [ REQS-1:0]                  request_valid,
    input  logic [ REQS-1:0]                  request_fresh,
    input  logic [ REQS-1:0][    QUEUE_W-1:0] request_queue,
    input  logic [ REQS-1:0][   TARGET_W-1:0] request_target,
    input  logic [ REQS-1:0][REQ_COUNT_W-1:0] request_free,
    output logic [ REQS-1:0]                  request_ok,
    output logic [ REQS-1:0][ SYN_RANK_W-1:0] request_rank
);

  localparam int unsigned COUNT_MAX = (1 << REQ_COUNT_W) - 1;
  localparam int unsigned COUNT_BITS = 64;

  logic [REQS-1:0][REQS-1:0] same_queue;
  logic [REQS-1:0][REQS-1:0] same_key;
  logic [REQS-1:0] first_fresh;
  logic [REQS-1:0][REQ_COUNT_W-1:0] fresh_count;
  logic [REQS-1:0] accepted;
  logic [REQS-1:0] leader;
  logic [REQS-1:0][SYN_RANK_W-1:0] leader_rank;

  // Compare every pair of requests
  always_comb begin
    for (int x = 0; x < REQS; x++) begin
      for (int y = 0; y < REQS; y++) begin
        same_queue[x][y] = (request_queue[x] == request_queue[y]);
        same_key[x][y]   = same_queue[x][y] && (request_target[x] == request_target[y]);
      end
    end
  end

  // Keep the first request of each fresh target
  always_comb begin
    for (int x = 0; x < REQS; x++) begin
      first_fresh[x] = request_valid[x] && request_fresh[x];
      for (int y = 0; y < x; y++) begin
        if (request_valid[y] && same_key[x][y]) first_fresh[x] = 1'b0;
      end
    end
  end

  // Count fresh targets of this lane and all lower lanes, accepted or not
  always_comb begin
    for (int x = 0; x < REQS; x++) begin
      logic [COUNT_BITS-1:0] counted;
      logic [6:0] total;
      counted = '0;
      for (int y = 0; y < REQS; y++) begin
        counted[y] = y / MAX_FLIPS <= x / MAX_FLIPS && first_fresh[y] && same_queue[x][y];
      end
      total = count_ones_64(counted);
      fresh_count[x] = (total > 7'(COUNT_MAX)) ? REQ_COUNT_W'(COUNT_MAX) : total[REQ_COUNT_W-1:0];
      request_ok[x] = !(request_valid[x] && request_fresh[x]) || (fresh_count[x] <= request_free[x]);
    end
  end

  // Pick the lowest accepted request of each fresh target
  always_comb begin
    for (int x = 0; x < REQS; x++) begin
      accepted[x] = request_valid[x] && lane_accept[x/MAX_FLIPS];
    end
    for (int x = 0; x < REQS; x++) begin
      leader[x] = accepted[x] && request_fresh[x];
      for (int y = 0; y < x; y++) begin
        if (accepted[y] && same_key[x][y]) leader[x] = 1'b0;
      end
    end
  end

  // Order new entries by lowest accepted lane, then by target
  always_comb begin
    for (int x = 0; x < REQS; x++) begin
      logic [COUNT_BITS-1:0] ahead;
      ahead = '0;
      for (int y = 0; y < REQS; y++) begin
        ahead[y] = y != x && leader[y] && same_queue[x][y]
            && (y / MAX_FLIPS < x / MAX_FLIPS
                || (y / MAX_FLIPS == x / MAX_FLIPS && request_target[y] < request_target[x]));
      end
      leader_rank[x] = SYN_RANK_W'(count_ones_64(ahead));
    end
    for (int x = 0; x < REQS; x++) begin
      request_rank[x] = '0;
      for (int y = 0; y < REQS; y++) begin
        if (leader[y] && same_key[x][y]) request_rank[x] = request_rank[x] | leader_rank[y];
      end
    end
  end

endmodule
