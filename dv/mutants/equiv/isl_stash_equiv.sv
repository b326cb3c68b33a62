// Stash port reset equivalence

module isl_stash_equiv (
    clk,
    rst_n,
    s_awvalid,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awuser,
    s_wvalid,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bready,
    st_sw_ready,
    tp_sa_valid,
    tp_sa_tag,
    tp_sa_err
);

  parameter P_CORES = 2;
  parameter P_SLICES = 1;
  parameter P_SETS = 4;
  parameter P_WAYS = 4;
  parameter P_MSHRS = 4;
  parameter P_WBS = 2;
  parameter P_WATS = 2;
  parameter P_SNPS = 2;
  parameter P_WAITS = 2;
  parameter P_GRANTS = 4;
  parameter P_PA = 16;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire s_awvalid;
  input wire [STASH_ID_W-1:0] s_awid;
  input wire [P_PA-1:0] s_awaddr;
  input wire [7:0] s_awlen;
  input wire [2:0] s_awsize;
  input wire [1:0] s_awburst;
  input wire [STASH_USER_W-1:0] s_awuser;
  input wire s_wvalid;
  input wire [STASH_DATA_W-1:0] s_wdata;
  input wire [STASH_STRB_W-1:0] s_wstrb;
  input wire s_wlast;
  input wire s_bready;
  input wire [P_SLICES-1:0] st_sw_ready;
  input wire [P_SLICES-1:0] tp_sa_valid;
  input wire [P_SLICES*STASH_TAG_W-1:0] tp_sa_tag;
  input wire [P_SLICES-1:0] tp_sa_err;

  // Collect the outputs of each copy
  wire original_s_awready;
  wire original_s_wready;
  wire original_s_bvalid;
  wire [STASH_ID_W-1:0] original_s_bid;
  wire [1:0] original_s_bresp;
  wire [P_SLICES-1:0] original_st_sw_valid;
  wire [P_SLICES*LINE_W-1:0] original_st_sw_addr;
  wire [P_SLICES*LINE_BITS-1:0] original_st_sw_data;
  wire [P_SLICES*LINE_BYTES-1:0] original_st_sw_mask;
  wire [P_SLICES-1:0] original_st_sw_pin;
  wire [P_SLICES*PART_W-1:0] original_st_sw_part;
  wire [P_SLICES*STASH_TAG_W-1:0] original_st_sw_tag;

  wire mutant_s_awready;
  wire mutant_s_wready;
  wire mutant_s_bvalid;
  wire [STASH_ID_W-1:0] mutant_s_bid;
  wire [1:0] mutant_s_bresp;
  wire [P_SLICES-1:0] mutant_st_sw_valid;
  wire [P_SLICES*LINE_W-1:0] mutant_st_sw_addr;
  wire [P_SLICES*LINE_BITS-1:0] mutant_st_sw_data;
  wire [P_SLICES*LINE_BYTES-1:0] mutant_st_sw_mask;
  wire [P_SLICES-1:0] mutant_st_sw_pin;
  wire [P_SLICES*PART_W-1:0] mutant_st_sw_part;
  wire [P_SLICES*STASH_TAG_W-1:0] mutant_st_sw_tag;

  isl_stash #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_original (
      .clk(clk),
      .rst_n(rst_n),
      .s_awvalid(s_awvalid),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awuser(s_awuser),
      .s_wvalid(s_wvalid),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bready(s_bready),
      .st_sw_ready(st_sw_ready),
      .tp_sa_valid(tp_sa_valid),
      .tp_sa_tag(tp_sa_tag),
      .tp_sa_err(tp_sa_err),
      .s_awready(original_s_awready),
      .s_wready(original_s_wready),
      .s_bvalid(original_s_bvalid),
      .s_bid(original_s_bid),
      .s_bresp(original_s_bresp),
      .st_sw_valid(original_st_sw_valid),
      .st_sw_addr(original_st_sw_addr),
      .st_sw_data(original_st_sw_data),
      .st_sw_mask(original_st_sw_mask),
      .st_sw_pin(original_st_sw_pin),
      .st_sw_part(original_st_sw_part),
      .st_sw_tag(original_st_sw_tag)
  );

  isl_stash_mutant #(
      .P_CORES(P_CORES),
      .P_SLICES(P_SLICES),
      .P_SETS(P_SETS),
      .P_WAYS(P_WAYS),
      .P_MSHRS(P_MSHRS),
      .P_WBS(P_WBS),
      .P_WATS(P_WATS),
      .P_SNPS(P_SNPS),
      .P_WAITS(P_WAITS),
      .P_GRANTS(P_GRANTS),
      .P_PA(P_PA)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .s_awvalid(s_awvalid),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
      .s_awuser(s_awuser),
      .s_wvalid(s_wvalid),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_wlast(s_wlast),
      .s_bready(s_bready),
      .st_sw_ready(st_sw_ready),
      .tp_sa_valid(tp_sa_valid),
      .tp_sa_tag(tp_sa_tag),
      .tp_sa_err(tp_sa_err),
      .s_awready(mutant_s_awready),
      .s_wready(mutant_s_wready),
      .s_bvalid(mutant_s_bvalid),
      .s_bid(mutant_s_bid),
      .s_bresp(mutant_s_bresp),
      .st_sw_valid(mutant_st_sw_valid),
      .st_sw_addr(mutant_st_sw_addr),
      .st_sw_data(mutant_st_sw_data),
      .st_sw_mask(mutant_st_sw_mask),
      .st_sw_pin(mutant_st_sw_pin),
      .st_sw_part(mutant_st_sw_part),
      .st_sw_tag(mutant_st_sw_tag)
  );

  // Hold reset in the first cycle
  isl_unit_start u_start (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Compare outputs
  // The partition of a line write, also the top field of its tag, is read only with the valid
  // of its slice.
  integer slice;

  always @* begin
    assert (original_s_awready == mutant_s_awready);
    assert (original_s_wready == mutant_s_wready);
    assert (original_s_bvalid == mutant_s_bvalid);
    assert (original_s_bid == mutant_s_bid);
    assert (original_s_bresp == mutant_s_bresp);
    assert (original_st_sw_valid == mutant_st_sw_valid);
    assert (original_st_sw_addr == mutant_st_sw_addr);
    assert (original_st_sw_data == mutant_st_sw_data);
    assert (original_st_sw_mask == mutant_st_sw_mask);
    assert (original_st_sw_pin == mutant_st_sw_pin);
    for (slice = 0; slice < P_SLICES; slice = slice + 1) begin
      assert (original_st_sw_tag[slice*STASH_TAG_W+:STAG_PART_LSB] ==
              mutant_st_sw_tag[slice*STASH_TAG_W+:STAG_PART_LSB]);
      if (original_st_sw_valid[slice]) begin
        assert (original_st_sw_tag[slice*STASH_TAG_W+STAG_PART_LSB+:PART_W] ==
                mutant_st_sw_tag[slice*STASH_TAG_W+STAG_PART_LSB+:PART_W]);
        assert (original_st_sw_part[slice*PART_W+:PART_W] ==
                mutant_st_sw_part[slice*PART_W+:PART_W]);
      end
    end
  end

endmodule
