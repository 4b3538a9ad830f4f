// Monitor and control definitions

package acf_ctl_pkg;

  // APB port
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned APB_STRB_W = APB_DATA_W / BYTE_W;
  localparam int unsigned APB_PROT_W = 3;

  // Register map, one 32-bit word per index in 0x000..0x07C
  localparam int unsigned REG_BYTE_OFFSET_W = 2;
  localparam int unsigned REG_INDEX_W = 5;
  localparam int unsigned REG_WORDS = 2 ** REG_INDEX_W;

  typedef enum logic [REG_INDEX_W-1:0] {
    REG_ID         = 5'd0,
    REG_CTRL       = 5'd1,
    REG_TX_CFG     = 5'd2,
    REG_RX_CFG     = 5'd3,
    REG_ALIGN_CFG  = 5'd4,
    REG_LINE_CFG   = 5'd5,
    REG_ERR_GAP    = 5'd6,
    REG_ERR_BURST  = 5'd7,
    REG_IRQ_STATUS = 5'd8,
    REG_IRQ_MASK   = 5'd9,
    REG_STATUS     = 5'd10,
    REG_CORR_ONES  = 5'd12,
    REG_CORR_ZEROS = 5'd13,
    REG_UNCORR     = 5'd14,
    REG_DEFERRED   = 5'd15,
    REG_PRE_FEC    = 5'd16,
    REG_LOF_EVENTS = 5'd17,
    REG_GCC_DROP   = 5'd18,
    REG_BEI_ACC    = 5'd19,
    REG_PRBS_ERR   = 5'd20,
    REG_RX_FRAMES  = 5'd21,
    REG_UNDERRUN0  = 5'd24,
    REG_UNDERRUN1  = 5'd25,
    REG_UNDERRUN2  = 5'd26,
    REG_UNDERRUN3  = 5'd27,
    REG_TX_DROP0   = 5'd28,
    REG_TX_DROP1   = 5'd29,
    REG_TX_DROP2   = 5'd30,
    REG_TX_DROP3   = 5'd31
  } reg_index_e;

  localparam logic [APB_DATA_W-1:0] BLOCK_ID = 32'h4143_4631;

  // Register images, reserved bits read as zero
  typedef struct packed {
    logic [29:0] rsvd;
    logic        rx_srst;
    logic        tx_srst;
  } ctrl_reg_t;

  typedef struct packed {
    logic [28:0]                rsvd;
    logic                       fec_bypass;
    logic [acf_pkg::CHAN_W-1:0] chan;
  } tx_cfg_reg_t;

  typedef struct packed {
    logic [27:0]             rsvd;
    logic                    fec_bypass;
    logic [acf_pkg::W_W-1:0] w;
  } rx_cfg_reg_t;

  localparam int unsigned ALIGN_FIELD_W = 4;

  typedef struct packed {
    logic [11:0] rsvd_high;
    logic [ALIGN_FIELD_W-1:0] n_loss;
    logic [3:0] rsvd_mid;
    logic [ALIGN_FIELD_W-1:0] n_lock;
    logic [3:0] rsvd_low;
    logic [ALIGN_FIELD_W-1:0] limit;
  } align_cfg_reg_t;

  typedef struct packed {
    logic [25:0] rsvd;
    logic        err_burst_en;
    logic        err_ratio_en;
    logic        client_loopback;
    logic        line_loopback;
    logic        prbs_chk_en;
    logic        prbs_gen_en;
  } line_cfg_reg_t;

  localparam int unsigned ERR_GAP_W = 16;
  localparam int unsigned BURST_POS_W = 11;

  typedef struct packed {
    logic [15:0]          rsvd;
    logic [ERR_GAP_W-1:0] gap;
  } err_gap_reg_t;

  typedef struct packed {
    logic [acf_pkg::WORD_IDX_W-1:0] word;
    logic [BURST_POS_W-1:0]         len;
    logic                           rsvd;
    logic [BURST_POS_W-1:0]         pos;
  } err_burst_reg_t;

  typedef struct packed {
    logic [15:0]                rsvd;
    logic                       out_adjusting;
    logic                       tx_announcing;
    logic [acf_pkg::CHAN_W-1:0] tx_chan;
    logic [acf_pkg::CHAN_W-1:0] rx_chan;
    logic [acf_pkg::W_W-1:0]    w_in_use;
    logic                       mode_mismatch;
    logic                       rx_bdi;
    logic                       lomf;
    logic                       lof;
    logic                       in_frame;
    acf_pkg::align_state_e      align_state;
  } status_reg_t;

  // Reset values
  localparam int unsigned ALIGN_LIMIT_MAX = 8;
  localparam int unsigned N_LOCK_DEFAULT = 2;
  localparam int unsigned N_LOCK_MIN = 2;
  localparam int unsigned N_LOSS_DEFAULT = 4;
  localparam int unsigned ERR_GAP_MIN = 100;

  localparam rx_cfg_reg_t RX_CFG_RESET = '{
      rsvd: '0,
      fec_bypass: 1'b0,
      w: acf_pkg::W_W'(acf_pkg::W_MAX)
  };

  localparam align_cfg_reg_t ALIGN_CFG_RESET = '{
      rsvd_high: '0,
      n_loss: ALIGN_FIELD_W'(N_LOSS_DEFAULT),
      rsvd_mid: '0,
      n_lock: ALIGN_FIELD_W'(N_LOCK_DEFAULT),
      rsvd_low: '0,
      limit: ALIGN_FIELD_W'(ALIGN_LIMIT_MAX)
  };

  localparam err_gap_reg_t ERR_GAP_RESET = '{rsvd: '0, gap: ERR_GAP_W'(ERR_GAP_MIN)};

  // Configuration registers as seen by the shadows
  typedef struct packed {
    tx_cfg_reg_t    tx_cfg;
    rx_cfg_reg_t    rx_cfg;
    align_cfg_reg_t align_cfg;
    line_cfg_reg_t  line_cfg;
    err_gap_reg_t   err_gap;
    err_burst_reg_t err_burst;
  } cfg_regs_t;

  localparam cfg_regs_t CFG_REGS_RESET = '{
      tx_cfg: '0,
      rx_cfg: RX_CFG_RESET,
      align_cfg: ALIGN_CFG_RESET,
      line_cfg: '0,
      err_gap: ERR_GAP_RESET,
      err_burst: '0
  };

  // Announcement length in frames
  localparam int unsigned ANN_FRAMES = 3;
  localparam int unsigned ANN_LEFT_W = 2;

  // Transmit shadow, loaded at the transmit frame boundary
  typedef struct packed {
    logic                           fec_bypass;
    logic                           prbs_gen_en;
    logic                           line_loopback;
    logic                           err_ratio_en;
    logic                           err_burst_en;
    logic [ERR_GAP_W-1:0]           err_gap;
    logic [BURST_POS_W-1:0]         burst_pos;
    logic [BURST_POS_W-1:0]         burst_len;
    logic [acf_pkg::WORD_IDX_W-1:0] burst_word;
  } tx_shadow_t;

  // Receive shadow, loaded at the receive output frame boundary
  typedef struct packed {
    logic [ALIGN_FIELD_W-1:0] align_limit;
    logic [ALIGN_FIELD_W-1:0] align_n_lock;
    logic [ALIGN_FIELD_W-1:0] align_n_loss;
    logic [acf_pkg::W_W-1:0]  w;
    logic                     fec_bypass;
    logic                     prbs_chk_en;
    logic                     client_loopback;
  } rx_shadow_t;

  // Counters
  localparam int unsigned COUNT_W = 32;

  localparam int unsigned COUNTER_INDEX_W = 5;

  typedef enum logic [COUNTER_INDEX_W-1:0] {
    CNT_CORR_ONES  = 5'd0,
    CNT_CORR_ZEROS = 5'd1,
    CNT_UNCORR     = 5'd2,
    CNT_DEFERRED   = 5'd3,
    CNT_LOF_EVENTS = 5'd4,
    CNT_GCC_DROP   = 5'd5,
    CNT_BEI_ACC    = 5'd6,
    CNT_PRBS_ERR   = 5'd7,
    CNT_RX_FRAMES  = 5'd8,
    CNT_UNDERRUN0  = 5'd9,
    CNT_UNDERRUN1  = 5'd10,
    CNT_UNDERRUN2  = 5'd11,
    CNT_UNDERRUN3  = 5'd12,
    CNT_TX_DROP0   = 5'd13,
    CNT_TX_DROP1   = 5'd14,
    CNT_TX_DROP2   = 5'd15,
    CNT_TX_DROP3   = 5'd16
  } counter_e;

  localparam int unsigned COUNTERS = int'(CNT_TX_DROP3) + 1;

  // Pre-FEC estimate run length, in output frames
  localparam int unsigned PRE_FEC_RUN_FRAMES = 64;

  // Widths of the statistics inputs
  localparam int unsigned CORR_INC_W = 12;
  localparam int unsigned UNCORR_COUNT_W = 11;
  localparam int unsigned DEFER_INC_W = 5;
  localparam int unsigned PRBS_INC_W = 12;
  localparam int unsigned DROP_INC_W = 2;

  // Register index of a counter
  function automatic reg_index_e counter_reg(input counter_e counter);
    case (counter)
      CNT_CORR_ONES:  return REG_CORR_ONES;
      CNT_CORR_ZEROS: return REG_CORR_ZEROS;
      CNT_UNCORR:     return REG_UNCORR;
      CNT_DEFERRED:   return REG_DEFERRED;
      CNT_LOF_EVENTS: return REG_LOF_EVENTS;
      CNT_GCC_DROP:   return REG_GCC_DROP;
      CNT_BEI_ACC:    return REG_BEI_ACC;
      CNT_PRBS_ERR:   return REG_PRBS_ERR;
      CNT_RX_FRAMES:  return REG_RX_FRAMES;
      CNT_UNDERRUN0:  return REG_UNDERRUN0;
      CNT_UNDERRUN1:  return REG_UNDERRUN1;
      CNT_UNDERRUN2:  return REG_UNDERRUN2;
      CNT_UNDERRUN3:  return REG_UNDERRUN3;
      CNT_TX_DROP0:   return REG_TX_DROP0;
      CNT_TX_DROP1:   return REG_TX_DROP1;
      CNT_TX_DROP2:   return REG_TX_DROP2;
      default:        return REG_TX_DROP3;
    endcase
  endfunction

  // Decide whether a byte address is in the register map
  function automatic logic reg_mapped(input logic [APB_ADDR_W-1:0] addr);
    if (addr[REG_BYTE_OFFSET_W-1:0] != '0) return 1'b0;
    if (addr[APB_ADDR_W-1:REG_BYTE_OFFSET_W+REG_INDEX_W] != '0) return 1'b0;
    case (addr[REG_BYTE_OFFSET_W+:REG_INDEX_W])
      REG_ID, REG_CTRL, REG_TX_CFG, REG_RX_CFG, REG_ALIGN_CFG, REG_LINE_CFG, REG_ERR_GAP,
      REG_ERR_BURST, REG_IRQ_STATUS, REG_IRQ_MASK, REG_STATUS:
      return 1'b1;
      REG_CORR_ONES, REG_CORR_ZEROS, REG_UNCORR, REG_DEFERRED, REG_PRE_FEC, REG_LOF_EVENTS,
      REG_GCC_DROP, REG_BEI_ACC, REG_PRBS_ERR, REG_RX_FRAMES:
      return 1'b1;
      REG_UNDERRUN0, REG_UNDERRUN1, REG_UNDERRUN2, REG_UNDERRUN3: return 1'b1;
      REG_TX_DROP0, REG_TX_DROP1, REG_TX_DROP2, REG_TX_DROP3: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Merge write data into a register image by byte strobes
  function automatic logic [APB_DATA_W-1:0] byte_merge(input logic [APB_DATA_W-1:0] old_value,
                                                       input logic [APB_DATA_W-1:0] write_data,
                                                       input logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < APB_STRB_W; b++) begin
      merged[b*BYTE_W+:BYTE_W] = strobe[b] ? write_data[b*BYTE_W+:BYTE_W] : old_value[b*BYTE_W+:BYTE_W];
    end
    return merged;
  endfunction

endpackage
