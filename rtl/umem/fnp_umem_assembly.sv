// Block assembly of one read port
//
// Every word that a bank reads for this port is written two cycles after its
// grant into the assembly RAM of its column and lane, at the row named by its
// tag. An arrival mask per tag tells when the oldest request is whole, and
// its row is then read from every lane and leaves the port one cycle later.
// A write of the vector port holds a tag with no words, so its done pulse
// keeps its place among the reads. A fetch port keeps its last block, and a
// block that reuses words of it takes them shifted by its reuse distance.
module fnp_umem_assembly #(
    parameter int NUM_BANKS = 32,
    parameter int WORDS = 16,
    parameter int TAGS = 32,
    parameter int LANES = 2,
    parameter bit HAS_WRITE = 1'b0,
    parameter bit HAS_REUSE = 1'b0,
    parameter int TAG_W = $clog2(TAGS),
    parameter int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1,
    parameter int LANE_W = (LANES > 1) ? $clog2(LANES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // A request taking its tag
    input logic                  i_alloc,
    input logic [     TAG_W-1:0] i_alloc_tag,
    input logic [     WORDS-1:0] i_alloc_en,
    input logic                  i_alloc_write,
    input logic                  i_alloc_reuse,
    input logic [WORD_IDX_W-1:0] i_alloc_shift,

    // Oldest outstanding request
    input  logic             i_oldest_valid,
    input  logic [TAG_W-1:0] i_oldest_tag,
    output logic             o_release,

    // Words read for this port, one a bank, two cycles after their grants
    input logic [NUM_BANKS-1:0]                           i_return_valid,
    input logic [NUM_BANKS-1:0][               TAG_W-1:0] i_return_tag,
    input logic [NUM_BANKS-1:0][          WORD_IDX_W-1:0] i_return_word,
    input logic [NUM_BANKS-1:0][              LANE_W-1:0] i_return_lane,
    input logic [NUM_BANKS-1:0][fnp_pkg::UMEM_WORD_W-1:0] i_bank_rdata,

    // Completions in acceptance order
    output logic                                       o_data_valid,
    output logic [WORDS-1:0][fnp_pkg::UMEM_WORD_W-1:0] o_data,
    output logic                                       o_done
);

  import fnp_pkg::*;

  typedef logic [UMEM_WORD_W-1:0] word_t;

  // A port with few tags gets RAMs of 32 rows, the smallest that the wrapper
  // builds from a macro, because a flop array of 1,024 bits a column costs
  // more cells than the rows it leaves unused
  localparam int MACRO_BITS = 4096;
  localparam int RAM_ROWS = (TAGS * UMEM_WORD_W < MACRO_BITS) ? MACRO_BITS / UMEM_WORD_W : TAGS;
  localparam int RAM_ADDR_W = $clog2(RAM_ROWS);

  // Tag state
  logic [WORDS-1:0] en_r[TAGS];
  logic [WORDS-1:0] arrived_r[TAGS];
  logic [WORDS-1:0] lane_r[TAGS];
  logic [TAGS-1:0] write_r;

  // Column writes
  logic [WORDS-1:0][LANES-1:0] column_wen;
  logic [WORDS-1:0][LANES-1:0][TAG_W-1:0] column_waddr;
  word_t [WORDS-1:0][LANES-1:0] column_wdata;
  word_t [WORDS-1:0][LANES-1:0] column_rdata;

  logic complete;
  logic complete_read;
  logic data_valid_r;
  logic done_r;
  logic [WORDS-1:0] head_en_r;
  logic [WORDS-1:0] head_lane_r;
  word_t [WORDS-1:0] fresh;
  word_t [WORDS-1:0] reused_data;
  logic [WORDS-1:0] head_reused;

  // Column and lane of every returning word, an AND-OR over the banks. The
  // grant gave each column and lane to at most one bank.
  logic [WORDS-1:0][LANES-1:0][NUM_BANKS-1:0] writer;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          writer[word][lane][bank] = i_return_valid[bank] && i_return_word[bank] == WORD_IDX_W'(word)
              && i_return_lane[bank] == LANE_W'(lane);
        end
      end
    end
  end

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        column_wen[word][lane]   = writer[word][lane] != '0;
        column_waddr[word][lane] = '0;
        column_wdata[word][lane] = '0;
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (writer[word][lane][bank]) begin
            column_waddr[word][lane] = column_waddr[word][lane] | i_return_tag[bank];
            column_wdata[word][lane] = column_wdata[word][lane] | i_bank_rdata[bank];
          end
        end
      end
    end
  end

  // Assembly RAMs
  assign complete = i_oldest_valid && ((arrived_r[i_oldest_tag] | ~en_r[i_oldest_tag]) == '1);
  assign complete_read = complete && !write_r[i_oldest_tag];

  // Reset gates the RAM enables, because the registers behind them are
  // unknown until the first reset edge
  logic [WORDS-1:0][LANES-1:0] ram_wen;
  logic ram_ren;

  assign ram_ren   = i_rst_n && complete_read;
  assign ram_wen   = i_rst_n ? column_wen : '0;
  assign o_release = complete;

  for (genvar word = 0; word < WORDS; word++) begin : g_column
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      fnp_ram_1r1w #(
          .WORDS(RAM_ROWS),
          .WIDTH(UMEM_WORD_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_ren  (ram_ren),
          .i_raddr(RAM_ADDR_W'(i_oldest_tag)),
          .o_rdata(column_rdata[word][lane]),
          .i_wen  (ram_wen[word][lane]),
          .i_waddr(RAM_ADDR_W'(column_waddr[word][lane])),
          .i_wdata(column_wdata[word][lane])
      );
    end
  end

  // Arrivals. An allocated tag has no word in flight, so the clear and the
  // sets never meet on one tag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        arrived_r[tag] <= '0;
      end
    end else begin
      if (i_alloc) begin
        arrived_r[i_alloc_tag] <= '0;
      end
      for (int word = 0; word < WORDS; word++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (column_wen[word][lane]) begin
            arrived_r[column_waddr[word][lane]][word] <= 1'b1;
          end
        end
      end
    end
  end

  // Lane of each arrived word, read only once the word has arrived
  always_ff @(posedge i_clk) begin
    for (int word = 0; word < WORDS; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (column_wen[word][lane]) begin
          lane_r[column_waddr[word][lane]][word] <= (lane != 0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      en_r[i_alloc_tag] <= i_alloc_en;
    end
  end

  if (HAS_WRITE) begin : g_write
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r <= '0;
      end else if (i_alloc) begin
        write_r[i_alloc_tag] <= i_alloc_write;
      end
    end
  end else begin : g_no_write
    logic unused_write;
    assign unused_write = i_alloc_write;
    assign write_r = '0;
  end

  // Output stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      data_valid_r <= complete_read;
      done_r <= complete && write_r[i_oldest_tag];
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete_read) begin
      head_en_r   <= en_r[i_oldest_tag];
      head_lane_r <= lane_r[i_oldest_tag];
    end
  end

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      if (!head_en_r[word]) begin
        fresh[word] = '0;
      end else if (LANES > 1 && head_lane_r[word]) begin
        fresh[word] = column_rdata[word][LANES-1];
      end else begin
        fresh[word] = column_rdata[word][0];
      end
    end
  end

  // Reuse of the previous block
  if (HAS_REUSE) begin : g_reuse
    logic [TAGS-1:0] reuse_r;
    logic [WORD_IDX_W-1:0] shift_r[TAGS];
    logic head_reuse_r;
    logic [WORD_IDX_W-1:0] head_shift_r;
    word_t [WORDS-1:0] previous_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        reuse_r <= '0;
      end else if (i_alloc) begin
        reuse_r[i_alloc_tag] <= i_alloc_reuse;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_alloc) begin
        shift_r[i_alloc_tag] <= i_alloc_shift;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_reuse_r <= 1'b0;
      end else if (complete_read) begin
        head_reuse_r <= reuse_r[i_oldest_tag];
      end
    end

    always_ff @(posedge i_clk) begin
      if (complete_read) begin
        head_shift_r <= shift_r[i_oldest_tag];
      end
      if (data_valid_r) begin
        previous_r <= o_data;
      end
    end

    assign reused_data = previous_r >> (UMEM_WORD_W * int'(head_shift_r));

    always_comb begin
      for (int word = 0; word < WORDS; word++) begin
        head_reused[word] = head_reuse_r && word + int'(head_shift_r) < WORDS;
      end
    end
  end else begin : g_no_reuse
    logic unused_reuse;
    assign unused_reuse = ^{i_alloc_reuse, i_alloc_shift};
    assign reused_data  = '0;
    assign head_reused  = '0;
  end

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      o_data[word] = head_reused[word] ? reused_data[word] : fresh[word];
    end
  end

  assign o_data_valid = data_valid_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  // Checks
  for (genvar word = 0; word < WORDS; word++) begin : g_check
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
      a_one_writer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(writer[word][lane]))
      else $error("fnp_umem_assembly: several banks write column %0d lane %0d", word, lane);

      a_word_expected :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          column_wen[word][lane] |-> en_r[column_waddr[word][lane]][word]
          && !arrived_r[column_waddr[word][lane]][word])
      else $error("fnp_umem_assembly: word %0d arrived unrequested or twice", word);
    end
  end

  a_alloc_not_returning :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc && i_oldest_valid |-> i_alloc_tag != i_oldest_tag)
  else $error("fnp_umem_assembly: tag allocated while outstanding");
`endif

endmodule
