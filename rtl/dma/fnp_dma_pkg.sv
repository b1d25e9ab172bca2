// Types and widths shared by the DMA submodules
package fnp_dma_pkg;

  import fnp_pkg::*;

  // Beats and pages
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_OFFSET_W;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned ROW_BEATS_W = DMA_ROW_BYTES_W - BEAT_OFFSET_W + 1;

  // Two unified-memory words, one port access
  localparam int unsigned PAIR_W = DMA_PORT_WORDS * UMEM_WORD_W;

  // Landing buffer
  localparam int unsigned LANDING_SLOTS = 32;
  localparam int unsigned SLOT_W = $clog2(LANDING_SLOTS);
  localparam int unsigned SLOT_BEAT_W = $clog2(AXI_READ_BURST_MAX);
  localparam int unsigned LANDING_WORDS = LANDING_SLOTS * AXI_READ_BURST_MAX;

  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0011;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'(BEAT_OFFSET_W);

  typedef logic [ROW_BEATS_W-1:0] row_beats_t;

  // Rows a burst may span, at most the depth of either row queue
  localparam int unsigned MERGE_ROWS = 32;
  localparam int unsigned MERGE_ROWS_W = $clog2(MERGE_ROWS + 1);

  // One row of a transfer. A row joins the one before it when it starts at
  // the byte after that row's last byte, in the same command.
  typedef struct packed {
    logic last;
    logic joins_prev;
    logic joins_next;
    logic [DMA_ROW_BYTES_W-1:0] row_bytes;
    umem_addr_t umem_addr;
    dram_addr_t dram_addr;
  } dma_row_t;

  // What the completion and error side needs of a command
  typedef struct packed {
    cmd_index_t index;
    sb_tag_t tag;
  } dma_info_t;

  // Commands of one queue in flight, and the number that names one of them
  // from the splitter to the error report of a read burst
  localparam int unsigned DMA_CMDS = SB_ENTRIES;
  localparam int unsigned CMD_SEQ_W = $clog2(DMA_CMDS);

  typedef logic [CMD_SEQ_W-1:0] cmd_seq_t;

  // DRAM beats touched by a row that starts at byte offset `offset` of its beat
  function automatic row_beats_t row_beats(logic [BEAT_OFFSET_W-1:0] offset,
                                           logic [DMA_ROW_BYTES_W-1:0] row_bytes);
    logic [DMA_ROW_BYTES_W:0] span;
    span = (DMA_ROW_BYTES_W + 1)'(offset) + (DMA_ROW_BYTES_W + 1)'(row_bytes) +
        (DMA_ROW_BYTES_W + 1)'(BEAT_BYTES - 1);
    return ROW_BEATS_W'(span >> BEAT_OFFSET_W);
  endfunction

  // Word pairs of a row in the unified memory
  function automatic row_beats_t row_pairs(logic [DMA_ROW_BYTES_W-1:0] row_bytes);
    logic [DMA_ROW_BYTES_W:0] span;
    span = (DMA_ROW_BYTES_W + 1)'(row_bytes) + (DMA_ROW_BYTES_W + 1)'(BEAT_BYTES - 1);
    return ROW_BEATS_W'(span >> BEAT_OFFSET_W);
  endfunction

  // A row touches one DRAM beat more than it has word pairs unless its
  // start offset and tail fit in one beat
  function automatic logic row_has_extra_beat(logic [BEAT_OFFSET_W-1:0] offset,
                                              logic [BEAT_OFFSET_W-1:0] tail);
    logic [BEAT_OFFSET_W:0] end_offset;
    end_offset = (BEAT_OFFSET_W + 1)'(offset) + (BEAT_OFFSET_W + 1)'(tail);
    if (tail == '0) begin
      return offset != '0;
    end
    return end_offset > (BEAT_OFFSET_W + 1)'(BEAT_BYTES);
  endfunction

  // DRAM address sum on the shared prefix adder
  function automatic dram_addr_t address_add(dram_addr_t augend, dram_addr_t addend);
    return dram_addr_t'(prefix_add(prefix_t'(augend), prefix_t'(addend)));
  endfunction

endpackage
