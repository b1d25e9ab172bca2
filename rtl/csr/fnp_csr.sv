// APB4 register block of Fulvetta-NPU.
// The address is decoded in the setup phase and the read data, the error
// response and the write permission are registered for the access phase, so
// no path runs from the APB inputs to o_prdata or o_pslverr. Writes and
// side effects (W1C, counter shadows) take place in the access phase. The
// sequencer owns the ring tail, the precision fields and the error record,
// and this block shows them.
module fnp_csr
  import fnp_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // APB4 completer
    input  logic                        i_psel,
    input  logic                        i_penable,
    input  logic                        i_pwrite,
    input  logic       [APB_ADDR_W-1:0] i_paddr,
    input  logic       [APB_DATA_W-1:0] i_pwdata,
    input  logic       [           3:0] i_pstrb,
    input  logic       [           2:0] i_pprot,
    output logic       [APB_DATA_W-1:0] o_prdata,
    output logic                        o_pready,
    output logic                        o_pslverr,
    output logic                        o_irq,
    // control to the sequencer
    output logic                        o_enable,
    output logic                        o_abort_set,
    output logic                        o_ctrl_clear,
    output dram_addr_t                  o_ring_base,
    output logic       [          16:0] o_ring_size,
    output cmd_index_t                  o_ring_head,
    output logic                        o_tail_write,
    output cmd_index_t                  o_tail_wdata,
    input  cmd_index_t                  i_ring_tail,
    output logic                        o_prec_write,
    output prec_cfg_t                   o_prec_wdata,
    input  prec_cfg_t                   i_prec,
    // status from the sequencer
    input  logic                        i_idle,
    input  logic                        i_stopped,
    input  logic                        i_aborting,
    input  logic                        i_abort_done,
    input  logic       [           3:0] i_err_code,
    input  cmd_index_t                  i_err_index,
    input  cmd_index_t                  i_err_next,
    input  logic                        i_err_event,
    input  logic                        i_abort_done_event,
    input  logic                        i_nan_event,
    input  cmd_index_t                  i_nan_index,
    input  logic                        i_barrier_event,
    input  cmd_index_t                  i_barrier_index,
    input  logic                        i_barrier_irq,
    // counter events
    input  logic                        i_mac_busy,
    input  logic                        i_conflict,
    input  logic                        i_dma_stall
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_PREC = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_HEAD = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_TAIL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_CODE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_INDEX = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_NEXT = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_NAN_INDEX = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_BARRIER_INDEX = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_BARRIER_COUNT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTER_BASE = 12'h080;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h464E_5055;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  localparam int unsigned IRQ_BITS = 4;
  localparam int unsigned IRQ_BARRIER = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_NAN = 2;
  localparam int unsigned IRQ_ABORT_DONE = 3;

  localparam int unsigned COUNTERS = 4;
  localparam int unsigned HALF_W = 32;
  localparam int unsigned CNT_CYCLES = 0;
  localparam int unsigned CNT_MAC_BUSY = 1;
  localparam int unsigned CNT_CONFLICT = 2;
  localparam int unsigned CNT_DMA_STALL = 3;

  localparam int unsigned RING_SIZE_W = 17;
  localparam logic [RING_SIZE_W-1:0] RING_SIZE_MAX = 17'h1_0000;

  // Phases
  logic setup;
  logic access;
  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable;

  // Registers
  logic enable_r;
  logic abort_r;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic irq_r;
  logic [AXI_ADDR_W-1:6] ring_base_r;
  logic [RING_SIZE_W-1:0] ring_size_r;
  cmd_index_t ring_head_r;
  logic nan_seen_r;
  cmd_index_t nan_index_r;
  cmd_index_t barrier_index_r;
  cmd_index_t barrier_count_r;
  logic [COUNTERS-1:0][HALF_W-1:0] counter_low_r;
  logic [COUNTERS-1:0][HALF_W-1:0] counter_high_r;
  logic [COUNTERS-1:0] carry_r;
  logic [APB_DATA_W-1:0] shadow_r;

  // Setup-phase decode, registered for the access phase
  logic [APB_DATA_W-1:0] rdata_nxt;
  logic [APB_DATA_W-1:0] rdata_r;
  logic error_nxt;
  logic error_r;
  logic shadow_load_nxt;
  logic shadow_load_r;
  logic [APB_DATA_W-1:0] shadow_nxt;
  logic [APB_DATA_W-1:0] shadow_value_r;
  logic shadow_carry_nxt;
  logic shadow_carry_r;

  logic [1:0] counter_select;
  logic counter_hi;
  logic counter_space;
  assign counter_space  = (i_paddr[APB_ADDR_W-1:5] == ADDR_COUNTER_BASE[APB_ADDR_W-1:5]);
  assign counter_select = i_paddr[4:3];
  assign counter_hi     = i_paddr[2];

  logic ring_size_ok;
  assign ring_size_ok = (i_pwdata[31:RING_SIZE_W] == '0)
                     && (i_pwdata[RING_SIZE_W-1:0] != '0)
                     && (i_pwdata[RING_SIZE_W-1:0] <= RING_SIZE_MAX)
                     && ((i_pwdata[RING_SIZE_W-1:0] & (i_pwdata[RING_SIZE_W-1:0] - 1'b1)) == '0);

  logic prec_ok;
  assign prec_ok = (i_pwdata[1:0] != PREC_RESERVED) && (i_pwdata[3:2] != PREC_RESERVED)
                && (i_pwdata[5:4] != PREC_RESERVED) && (i_pwdata[7:6] != PREC_RESERVED);

  logic [APB_DATA_W-1:0] status_value;
  assign status_value = {27'd0, nan_seen_r, i_abort_done, i_aborting, i_stopped, i_idle};

  always_comb begin
    rdata_nxt        = '0;
    error_nxt        = 1'b0;
    shadow_load_nxt  = 1'b0;
    shadow_nxt       = '0;
    shadow_carry_nxt = 1'b0;

    if (i_pwrite) begin
      case ({
        i_paddr[APB_ADDR_W-1:2], 2'b00
      })
        ADDR_CTRL, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_RING_HEAD: error_nxt = 1'b0;
        ADDR_PREC: error_nxt = !i_idle || !prec_ok;
        ADDR_RING_BASE_LO, ADDR_RING_BASE_HI, ADDR_RING_TAIL: error_nxt = enable_r;
        ADDR_RING_SIZE: error_nxt = enable_r || !ring_size_ok;
        default: error_nxt = 1'b1;
      endcase
      if (i_pstrb != 4'hF) begin
        error_nxt = 1'b1;
      end
    end else if (counter_space) begin
      rdata_nxt = counter_hi ? shadow_r : counter_low_r[counter_select];
      shadow_load_nxt = !counter_hi;
      shadow_nxt = counter_high_r[counter_select];
      shadow_carry_nxt = carry_r[counter_select];
    end else begin
      case ({
        i_paddr[APB_ADDR_W-1:2], 2'b00
      })
        ADDR_ID: rdata_nxt = ID_VALUE;
        ADDR_VERSION: rdata_nxt = VERSION_VALUE;
        ADDR_CTRL: rdata_nxt = {30'd0, abort_r, enable_r};
        ADDR_STATUS: rdata_nxt = status_value;
        ADDR_IRQ_STATUS: rdata_nxt = {28'd0, irq_status_r};
        ADDR_IRQ_ENABLE: rdata_nxt = {28'd0, irq_enable_r};
        ADDR_PREC: rdata_nxt = {24'd0, i_prec};
        ADDR_RING_BASE_LO: rdata_nxt = {ring_base_r[31:6], 6'd0};
        ADDR_RING_BASE_HI: rdata_nxt = {24'd0, ring_base_r[AXI_ADDR_W-1:32]};
        ADDR_RING_SIZE: rdata_nxt = {15'd0, ring_size_r};
        ADDR_RING_HEAD: rdata_nxt = ring_head_r;
        ADDR_RING_TAIL: rdata_nxt = i_ring_tail;
        ADDR_ERR_CODE: rdata_nxt = {28'd0, i_err_code};
        ADDR_ERR_INDEX: rdata_nxt = i_err_index;
        ADDR_ERR_NEXT: rdata_nxt = i_err_next;
        ADDR_NAN_INDEX: rdata_nxt = nan_index_r;
        ADDR_BARRIER_INDEX: rdata_nxt = barrier_index_r;
        ADDR_BARRIER_COUNT: rdata_nxt = barrier_count_r;
        default: error_nxt = 1'b1;
      endcase
    end
  end

  logic [APB_ADDR_W-1:0] addr_r;
  logic [APB_DATA_W-1:0] wdata_r;
  logic write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r        <= '0;
      error_r        <= 1'b0;
      shadow_load_r  <= 1'b0;
      shadow_value_r <= '0;
      shadow_carry_r <= 1'b0;
      addr_r         <= '0;
      wdata_r        <= '0;
      write_r        <= 1'b0;
    end else if (setup) begin
      rdata_r        <= error_nxt ? '0 : rdata_nxt;
      error_r        <= error_nxt;
      shadow_load_r  <= shadow_load_nxt;
      shadow_value_r <= shadow_nxt;
      shadow_carry_r <= shadow_carry_nxt;
      addr_r         <= {i_paddr[APB_ADDR_W-1:2], 2'b00};
      wdata_r        <= i_pwdata;
      write_r        <= i_pwrite;
    end
  end

  assign o_pready  = access && i_rst_n;
  assign o_pslverr = access && i_rst_n && error_r;
  assign o_prdata  = rdata_r;

  // Access-phase writes
  logic write_ok;
  assign write_ok = access && write_r && !error_r;

  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_ring_base_lo;
  logic write_ring_base_hi;
  logic write_ring_size;
  logic write_ring_head;
  assign write_ctrl         = write_ok && (addr_r == ADDR_CTRL);
  assign write_irq_status   = write_ok && (addr_r == ADDR_IRQ_STATUS);
  assign write_irq_enable   = write_ok && (addr_r == ADDR_IRQ_ENABLE);
  assign write_ring_base_lo = write_ok && (addr_r == ADDR_RING_BASE_LO);
  assign write_ring_base_hi = write_ok && (addr_r == ADDR_RING_BASE_HI);
  assign write_ring_size    = write_ok && (addr_r == ADDR_RING_SIZE);
  assign write_ring_head    = write_ok && (addr_r == ADDR_RING_HEAD);

  assign o_tail_write       = write_ok && (addr_r == ADDR_RING_TAIL);
  assign o_tail_wdata       = wdata_r;
  assign o_prec_write       = write_ok && (addr_r == ADDR_PREC);
  assign o_prec_wdata       = prec_cfg_t'(wdata_r[7:0]);

  // Control register
  logic abort_request;
  logic clear_request;
  logic counter_clear;
  assign abort_request = write_ctrl && wdata_r[1] && enable_r && !abort_r;
  assign clear_request = write_ctrl && !wdata_r[0] && !wdata_r[1] && (i_abort_done || i_stopped);
  assign counter_clear = write_ctrl && wdata_r[2];

  logic enable_nxt;
  logic abort_nxt;
  always_comb begin
    enable_nxt = enable_r;
    abort_nxt  = abort_r;
    if (write_ctrl) begin
      enable_nxt = wdata_r[0];
      // An abort in progress stays set until it is done and cleared
      if (abort_request) begin
        abort_nxt = 1'b1;
      end else if (abort_r && !wdata_r[1] && i_abort_done) begin
        abort_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      abort_r  <= 1'b0;
    end else begin
      enable_r <= enable_nxt;
      abort_r  <= abort_nxt;
    end
  end

  assign o_enable     = enable_r;
  assign o_abort_set  = abort_request;
  assign o_ctrl_clear = clear_request;

  // Interrupt status, an event wins over a clearing write
  logic [IRQ_BITS-1:0] irq_events;
  assign irq_events[IRQ_BARRIER]    = i_barrier_event && i_barrier_irq;
  assign irq_events[IRQ_ERROR]      = i_err_event;
  assign irq_events[IRQ_NAN]        = i_nan_event;
  assign irq_events[IRQ_ABORT_DONE] = i_abort_done_event;

  logic [IRQ_BITS-1:0] irq_status_nxt;
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (write_irq_status) begin
      irq_status_nxt = irq_status_nxt & ~wdata_r[IRQ_BITS-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_events;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      if (write_irq_enable) begin
        irq_enable_r <= wdata_r[IRQ_BITS-1:0];
      end
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // Ring registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base_r <= '0;
      ring_size_r <= RING_SIZE_W'(1);
      ring_head_r <= '0;
    end else begin
      if (write_ring_base_lo) begin
        ring_base_r[31:6] <= wdata_r[31:6];
      end
      if (write_ring_base_hi) begin
        ring_base_r[AXI_ADDR_W-1:32] <= wdata_r[AXI_ADDR_W-33:0];
      end
      if (write_ring_size) begin
        ring_size_r <= wdata_r[RING_SIZE_W-1:0];
      end
      if (write_ring_head) begin
        ring_head_r <= wdata_r;
      end
    end
  end

  assign o_ring_base = {ring_base_r, 6'd0};
  assign o_ring_size = ring_size_r;
  assign o_ring_head = ring_head_r;

  // NaN and barrier records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nan_seen_r      <= 1'b0;
      nan_index_r     <= '0;
      barrier_index_r <= '0;
      barrier_count_r <= '0;
    end else begin
      if (i_nan_event && !nan_seen_r) begin
        nan_seen_r  <= 1'b1;
        nan_index_r <= i_nan_index;
      end
      if (i_barrier_event) begin
        barrier_index_r <= i_barrier_index;
        barrier_count_r <= barrier_count_r + 1'b1;
      end
    end
  end

  // Counters and the shadow of their upper halves
  //
  // Each counter is two 32-bit halves. A wrap of the low half sets carry_r,
  // and the high half takes it one cycle later, so for that one cycle the
  // counter is {high + carry, low}. A LO read samples the carry with the high
  // half and the shadow adds it in the access phase, which keeps the pair
  // exactly as it was in the sampling cycle.
  logic [COUNTERS-1:0] counter_events;
  assign counter_events[CNT_CYCLES]    = 1'b1;
  assign counter_events[CNT_MAC_BUSY]  = i_mac_busy;
  assign counter_events[CNT_CONFLICT]  = i_conflict;
  assign counter_events[CNT_DMA_STALL] = i_dma_stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear) begin
      counter_low_r  <= '0;
      counter_high_r <= '0;
      carry_r        <= '0;
    end else begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        if (counter_events[index]) begin
          counter_low_r[index] <= counter_low_r[index] + 1'b1;
        end
        carry_r[index] <= counter_events[index] && counter_low_r[index] == '1;
        counter_high_r[index] <= counter_high_r[index] + HALF_W'(carry_r[index]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= '0;
    end else if (access && shadow_load_r) begin
      shadow_r <= shadow_value_r + HALF_W'(shadow_carry_r);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  property p_access_after_setup;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_psel && i_penable && cycles_since_reset >= 1 |-> $past(
        i_psel
    );
  endproperty
  a_access_after_setup :
  assert property (p_access_after_setup)
  else $error("APB access phase without a setup phase");

  property p_stable_address;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_psel && i_penable && cycles_since_reset >= 1 |-> $stable(
        i_paddr
    ) && $stable(
        i_pwrite
    );
  endproperty
  a_stable_address :
  assert property (p_stable_address)
  else $error("APB address or direction changed between setup and access");

  property p_abort_needs_enable;
    @(posedge i_clk) disable iff (!i_rst_n) o_abort_set |-> enable_r;
  endproperty
  a_abort_needs_enable :
  assert property (p_abort_needs_enable)
  else $error("abort set while disabled");

  property p_no_ready_outside_access;
    @(posedge i_clk) !(i_psel && i_penable) |-> !o_pready && !o_pslverr;
  endproperty
  a_no_ready_outside_access :
  assert property (p_no_ready_outside_access)
  else $error("PREADY or PSLVERR outside an access phase");

  property p_irq_follows_status;
    @(posedge i_clk) disable iff (!i_rst_n) cycles_since_reset >= 1 |-> o_irq == $past(
        |(irq_status_r & irq_enable_r)
    );
  endproperty
  a_irq_follows_status :
  assert property (p_irq_follows_status)
  else $error("interrupt does not follow its status");

  // The low half wraps at most once in 2^32 cycles, so a carry never waits
  property p_carry_taken;
    @(posedge i_clk) disable iff (!i_rst_n)
        carry_r != '0 ##1 cycles_since_reset >= 1 |-> carry_r == '0;
  endproperty
  a_carry_taken :
  assert property (p_carry_taken)
  else $error("counter carry pending two cycles in a row");
`endif

  logic unused_inputs;
  assign unused_inputs = ^{i_pprot};

endmodule
