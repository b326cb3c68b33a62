// Memory slave model

module isl_mem_model #(
    parameter P_PA = 40,
    parameter ID_W = 6,
    parameter LATENCY_MIN = 8,
    parameter LATENCY_MAX = 30,
    parameter READY_PCT = 70
) (
    input wire clk,
    input wire rst_n,

    // Read address and data
    input  wire            m_arvalid,
    output reg             m_arready,
    input  wire [ID_W-1:0] m_arid,
    input  wire [P_PA-1:0] m_araddr,
    input  wire [     7:0] m_arlen,
    input  wire [     2:0] m_arsize,
    input  wire [     1:0] m_arburst,
    output reg             m_rvalid,
    input  wire            m_rready,
    output reg  [ID_W-1:0] m_rid,
    output reg  [   255:0] m_rdata,
    output reg  [     1:0] m_rresp,
    output reg             m_rlast,
    output reg             m_ruser,

    // Write address, data and response
    input  wire            m_awvalid,
    output reg             m_awready,
    input  wire [ID_W-1:0] m_awid,
    input  wire [P_PA-1:0] m_awaddr,
    input  wire [     7:0] m_awlen,
    input  wire [     2:0] m_awsize,
    input  wire [     1:0] m_awburst,
    input  wire            m_wvalid,
    output reg             m_wready,
    input  wire [   255:0] m_wdata,
    input  wire [    31:0] m_wstrb,
    input  wire            m_wlast,
    input  wire            m_wuser,
    output reg             m_bvalid,
    input  wire            m_bready,
    output reg  [ID_W-1:0] m_bid,
    output reg  [     1:0] m_bresp
);

  localparam LINE_W = P_PA - 6;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [LINE_W-1:0] line;
    bit                beat;
    int                due;
  } read_t;

  typedef struct {
    logic [ID_W-1:0]   id;
    logic [LINE_W-1:0] line;
  } write_t;

  // Line image and statistics
  logic [511:0] image[logic [LINE_W-1:0]];
  logic [1:0] read_resp[logic [LINE_W-1:0]];
  int writes_to[logic [LINE_W-1:0]];
  int open_writes[logic [LINE_W-1:0]];
  read_t reads[$];
  write_t aw_q[$];
  write_t b_q[$];
  int b_due[$];
  logic [255:0] w_beats[$];
  int errors;
  int reads_done;
  int writes_done;
  int ready_pct;
  int cycle;
  int beat_index;

  // Set by the testbench to hold back read beats not yet started
  bit r_hold;

  // Default contents of a line never written
  function automatic logic [511:0] initial_value(input logic [LINE_W-1:0] line);
    logic [511:0] value;
    logic [ 63:0] wide;
    wide = 64'(line);
    for (int w = 0; w < 16; w++) value[w*32+:32] = {wide[23:0], 8'(w)} ^ 32'h5a3c_0f00;
    return value;
  endfunction

  function automatic logic [511:0] peek(input logic [LINE_W-1:0] line);
    return image.exists(line) ? image[line] : initial_value(line);
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("memory model cycle %0d: %s", cycle, what);
  endfunction

  initial begin
    errors = 0;
    reads_done = 0;
    writes_done = 0;
    ready_pct = READY_PCT;
    cycle = 0;
    beat_index = 0;
    r_hold = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_arready <= 0;
      m_rvalid <= 0;
      m_rid <= 0;
      m_rdata <= 0;
      m_rresp <= 0;
      m_rlast <= 0;
      m_ruser <= 0;
      m_awready <= 0;
      m_wready <= 0;
      m_bvalid <= 0;
      m_bid <= 0;
      m_bresp <= 0;
      reads.delete();
      aw_q.delete();
      b_q.delete();
      b_due.delete();
      w_beats.delete();
      beat_index = 0;
    end else begin
      cycle++;

      // Take read requests
      if (m_arvalid && m_arready) begin
        read_t rd;
        if (m_arlen != 8'd1 || m_arsize != 3'd5 || m_arburst != 2'b10)
          fail($sformatf("read burst len %0d size %0d burst %0d", m_arlen, m_arsize, m_arburst));
        if (m_araddr[4:0] != 0) fail("read address not beat aligned");
        rd.id   = m_arid;
        rd.line = m_araddr[P_PA-1:6];
        rd.beat = m_araddr[5];
        rd.due  = cycle + $urandom_range(LATENCY_MIN, LATENCY_MAX);
        if (open_writes.exists(rd.line) && open_writes[rd.line] > 0)
          fail($sformatf("read of line %h overtakes its write", rd.line));
        reads.push_back(rd);
      end
      m_arready <= ($urandom_range(99) < ready_pct);

      // Return read beats, critical beat first
      if (m_rvalid && m_rready) begin
        if (m_rlast) begin
          void'(reads.pop_front());
          reads_done++;
          beat_index = 0;
        end else begin
          beat_index = 1;
        end
      end
      if ((!m_rvalid || m_rready) && !r_hold && reads.size() > 0 && reads[0].due <= cycle && $urandom_range(
              3
          ) != 0) begin
        logic [511:0] value;
        bit beat;
        value = peek(reads[0].line);
        beat  = reads[0].beat ^ (beat_index == 1);
        m_rvalid <= 1;
        m_rid <= reads[0].id;
        m_rdata <= value[beat*256+:256];
        m_rresp <= read_resp.exists(reads[0].line) ? read_resp[reads[0].line] : 2'b00;
        m_rlast <= (beat_index == 1);
        m_ruser <= 0;
      end else if (m_rvalid && m_rready) begin
        m_rvalid <= 0;
      end

      // Take write addresses
      if (m_awvalid && m_awready) begin
        write_t wr;
        if (m_awlen != 8'd1 || m_awsize != 3'd5 || m_awburst != 2'b01)
          fail($sformatf("write burst len %0d size %0d burst %0d", m_awlen, m_awsize, m_awburst));
        if (m_awaddr[5:0] != 0) fail("write address not line aligned");
        wr.id   = m_awid;
        wr.line = m_awaddr[P_PA-1:6];
        if (!open_writes.exists(wr.line)) open_writes[wr.line] = 0;
        open_writes[wr.line]++;
        aw_q.push_back(wr);
      end
      m_awready <= ($urandom_range(99) < ready_pct);

      // Take write beats and complete lines
      if (m_wvalid && m_wready) begin
        if (m_wstrb != 32'hffff_ffff) fail("partial write strobe");
        w_beats.push_back(m_wdata);
        if (m_wlast != (w_beats.size() == 2)) fail("WLAST on the wrong beat");
        if (m_wlast) begin
          if (aw_q.size() == 0) begin
            fail("write data without address");
          end else begin
            image[aw_q[0].line] = {w_beats[1], w_beats[0]};
            if (!writes_to.exists(aw_q[0].line)) writes_to[aw_q[0].line] = 0;
            writes_to[aw_q[0].line]++;
            b_q.push_back(aw_q.pop_front());
            b_due.push_back(cycle + $urandom_range(2, 12));
          end
          w_beats.delete();
        end
      end
      m_wready <= ($urandom_range(99) < ready_pct);

      // Send write responses
      if (m_bvalid && m_bready) begin
        open_writes[b_q[0].line]--;
        void'(b_q.pop_front());
        void'(b_due.pop_front());
        writes_done++;
        m_bvalid <= 0;
      end else if (!m_bvalid && b_q.size() > 0 && b_due[0] <= cycle) begin
        m_bvalid <= 1;
        m_bid <= b_q[0].id;
        m_bresp <= 2'b00;
      end
    end
  end

endmodule
