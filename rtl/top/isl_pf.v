// Stream prefetcher

module isl_pf (
    clk,
    rst_n,
    xb_tr_valid,
    xb_tr_op,
    xb_tr_addr,
    xb_tr_part,
    cf_gen,
    cf_pf_en,
    cf_pf_base,
    cf_pf_limit,
    cf_pf_dist,
    bw_hold,
    fe_pq_ready,
    pf_pq_valid,
    pf_pq_addr,
    pf_pq_part,
    pf_cnt_issue
);

  parameter P_CORES = 8;
  parameter P_SLICES = 4;
  parameter P_SETS = 2048;
  parameter P_WAYS = 16;
  parameter P_MSHRS = 32;
  parameter P_WBS = 16;
  parameter P_WATS = 40;
  parameter P_SNPS = 16;
  parameter P_WAITS = 16;
  parameter P_GRANTS = 64;
  parameter P_PA = 40;
  parameter P_PF_STREAMS = 2;

  `include "isl_defs.vh"
  `include "isl_params.vh"

  input wire clk;
  input wire rst_n;

  // Crossbar port registers
  input wire [P_CORES-1:0] xb_tr_valid;
  input wire [P_CORES*REQ_OP_W-1:0] xb_tr_op;
  input wire [P_CORES*LINE_W-1:0] xb_tr_addr;
  input wire [P_CORES*PART_W-1:0] xb_tr_part;

  // Committed settings
  input wire [GEN_W-1:0] cf_gen;
  input wire [PF_REGIONS-1:0] cf_pf_en;
  input wire [PF_REGIONS*PAGE_W-1:0] cf_pf_base;
  input wire [PF_REGIONS*PAGE_W-1:0] cf_pf_limit;
  input wire [PF_DIST_W-1:0] cf_pf_dist;

  // Partitions held per slice, element slice*PARTS+part
  input wire [P_SLICES*PARTS-1:0] bw_hold;

  // Slice prefetch queues
  input wire [P_SLICES-1:0] fe_pq_ready;
  output reg [P_SLICES-1:0] pf_pq_valid;
  output reg [LINE_W-1:0] pf_pq_addr;
  output reg [PART_W-1:0] pf_pq_part;
  output reg pf_cnt_issue;

  localparam STREAMS = P_CORES * P_PF_STREAMS;
  localparam AGE_W = (P_PF_STREAMS > 1) ? $clog2(P_PF_STREAMS) : 1;
  localparam REGION_W = (PF_REGIONS > 1) ? $clog2(PF_REGIONS) : 1;
  localparam PAGE_LINE_W = PAGE_OFS_W - LINE_OFS_W;
  localparam [LINE_W-1:0] LINE_ONE = 1;
  localparam [PF_DIST_W-1:0] COUNT_ONE = 1;
  localparam [P_PF_STREAMS-1:0] STREAM_ONE = 1;
  localparam [P_SLICES-1:0] SLICE_ONE = 1;

  // Register the committed settings
  // A COMMIT is seen one cycle after it reaches cf_gen, and the settings are adopted in the
  // cycle after that, together with the clear, so a stream never sees a region change.
  reg [GEN_W-1:0] pf_cf_gen_d1;
  reg [PF_REGIONS-1:0] pf_cf_en_d1;
  reg [PF_REGIONS*PAGE_W-1:0] pf_cf_base_d1;
  reg [PF_REGIONS*PAGE_W-1:0] pf_cf_limit_d1;
  reg [PF_DIST_W-1:0] pf_cf_dist_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_cf_gen_d1   <= {GEN_W{1'b0}};
      pf_cf_en_d1    <= {PF_REGIONS{1'b0}};
      pf_cf_base_d1  <= {PF_REGIONS * PAGE_W{1'b0}};
      pf_cf_limit_d1 <= {PF_REGIONS * PAGE_W{1'b0}};
      pf_cf_dist_d1  <= PF_DIST_RESET;
    end else begin
      pf_cf_gen_d1   <= cf_gen;
      pf_cf_en_d1    <= cf_pf_en;
      pf_cf_base_d1  <= cf_pf_base;
      pf_cf_limit_d1 <= cf_pf_limit;
      pf_cf_dist_d1  <= cf_pf_dist;
    end
  end

  // Hold the active settings
  reg [GEN_W-1:0] pf_act_gen;
  reg [PF_REGIONS-1:0] pf_act_en;
  reg [PF_REGIONS*PAGE_W-1:0] pf_act_base;
  reg [PF_REGIONS*PAGE_W-1:0] pf_act_limit;
  reg [PF_DIST_W-1:0] pf_act_dist;
  wire pf_commit;

  assign pf_commit = (pf_cf_gen_d1 != pf_act_gen);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_act_gen   <= {GEN_W{1'b0}};
      pf_act_en    <= {PF_REGIONS{1'b0}};
      pf_act_base  <= {PF_REGIONS * PAGE_W{1'b0}};
      pf_act_limit <= {PF_REGIONS * PAGE_W{1'b0}};
      pf_act_dist  <= PF_DIST_RESET;
    end else if (pf_commit) begin
      pf_act_gen   <= pf_cf_gen_d1;
      pf_act_en    <= pf_cf_en_d1;
      pf_act_base  <= pf_cf_base_d1;
      pf_act_limit <= pf_cf_limit_d1;
      pf_act_dist  <= pf_cf_dist_d1;
    end
  end

  // First and last line of each region
  wire [PF_REGIONS*LINE_W-1:0] pf_first;
  wire [PF_REGIONS*LINE_W-1:0] pf_last;

  genvar region;
  generate
    for (region = 0; region < PF_REGIONS; region = region + 1) begin : g_region
      assign pf_first[region*LINE_W+:LINE_W] = {
        pf_act_base[region*PAGE_W+:PAGE_W], {PAGE_LINE_W{1'b0}}
      };
      assign pf_last[region*LINE_W+:LINE_W] = {
        pf_act_limit[region*PAGE_W+:PAGE_W], {PAGE_LINE_W{1'b1}}
      };
    end
  endgenerate

  // Stream table, element core*P_PF_STREAMS+stream
  reg [STREAMS-1:0] pf_st_valid;
  reg [STREAMS-1:0] pf_st_live;
  reg [STREAMS*REGION_W-1:0] pf_st_region;
  reg [STREAMS*LINE_W-1:0] pf_st_expect;
  reg [STREAMS*LINE_W-1:0] pf_st_fetch;
  reg [STREAMS*PF_DIST_W-1:0] pf_st_count;
  reg [STREAMS*PART_W-1:0] pf_st_part;
  reg [STREAMS*AGE_W-1:0] pf_st_age;

  // Issue state per stream
  wire [STREAMS*SLICE_W-1:0] pf_st_slice;
  wire [STREAMS-1:0] pf_want;
  wire [STREAMS-1:0] pf_go;
  wire [STREAMS-1:0] pf_grant;

  // Training register per core
  reg [P_CORES-1:0] pf_tr_valid_d1;
  reg [P_CORES*REGION_W-1:0] pf_tr_region_d1;
  reg [P_CORES*LINE_W-1:0] pf_tr_line_d1;
  reg [P_CORES*PF_REGIONS*LINE_W-1:0] pf_tr_next_d1;
  reg [P_CORES*PART_W-1:0] pf_tr_part_d1;

  genvar core;
  genvar stream;
  generate
    for (core = 0; core < P_CORES; core = core + 1) begin : g_core
      wire [LINE_W-1:0] line;
      wire [PAGE_W-1:0] page;
      wire [LINE_W-1:0] line_inc;
      wire [REQ_OP_W-1:0] op;
      wire read;
      reg [PF_REGIONS-1:0] in_region;
      reg [REGION_W-1:0] region_pick;
      reg [PF_REGIONS*LINE_W-1:0] next;
      integer r;

      assign line = xb_tr_addr[core*LINE_W+:LINE_W];
      assign page = line[LINE_W-1:PAGE_LINE_W];
      assign line_inc = line + LINE_ONE;
      assign op = xb_tr_op[core*REQ_OP_W+:REQ_OP_W];
      assign read = (op == REQ_READ_SHARED) || (op == REQ_READ_UNIQUE);

      // Compare the page with each region and find the following line
      // A page in two regions belongs to the lower-numbered one.
      always @* begin
        region_pick = {REGION_W{1'b0}};
        for (r = PF_REGIONS - 1; r >= 0; r = r - 1) begin
          in_region[r] = pf_act_en[r] && (page >= pf_act_base[r*PAGE_W+:PAGE_W]) &&
              (page <= pf_act_limit[r*PAGE_W+:PAGE_W]);
          if (in_region[r]) region_pick = r[REGION_W-1:0];
          next[r*LINE_W+:LINE_W] = (line == pf_last[r*LINE_W+:LINE_W]) ?
              pf_first[r*LINE_W+:LINE_W] : line_inc;
        end
      end

      // Register the training read
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pf_tr_valid_d1[core] <= 1'b0;
          pf_tr_region_d1[core*REGION_W+:REGION_W] <= {REGION_W{1'b0}};
          pf_tr_line_d1[core*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
          pf_tr_next_d1[core*PF_REGIONS*LINE_W+:PF_REGIONS*LINE_W] <= {PF_REGIONS * LINE_W{1'b0}};
          pf_tr_part_d1[core*PART_W+:PART_W] <= {PART_W{1'b0}};
        end else begin
          pf_tr_valid_d1[core] <= xb_tr_valid[core] && read && (|in_region) && !pf_commit;
          pf_tr_region_d1[core*REGION_W+:REGION_W] <= region_pick;
          pf_tr_line_d1[core*LINE_W+:LINE_W] <= line;
          pf_tr_next_d1[core*PF_REGIONS*LINE_W+:PF_REGIONS*LINE_W] <= next;
          pf_tr_part_d1[core*PART_W+:PART_W] <= xb_tr_part[core*PART_W+:PART_W];
        end
      end

      // Match the registered read against the core's streams
      wire tr_valid = pf_tr_valid_d1[core];
      wire [REGION_W-1:0] tr_region = pf_tr_region_d1[core*REGION_W+:REGION_W];
      wire [LINE_W-1:0] tr_line = pf_tr_line_d1[core*LINE_W+:LINE_W];
      wire [PF_REGIONS*LINE_W-1:0] tr_next;
      wire [P_PF_STREAMS-1:0] match;
      wire [P_PF_STREAMS-1:0] match_live;
      wire [P_PF_STREAMS-1:0] victim;
      reg [P_PF_STREAMS-1:0] advance;
      reg [P_PF_STREAMS-1:0] replace;
      reg [AGE_W-1:0] used_age;
      integer s;

      assign tr_next = pf_tr_next_d1[core*PF_REGIONS*LINE_W+:PF_REGIONS*LINE_W];

      for (stream = 0; stream < P_PF_STREAMS; stream = stream + 1) begin : g_match
        localparam I = core * P_PF_STREAMS + stream;
        localparam [31:0] OLDEST = P_PF_STREAMS - 1;

        assign match[stream] = tr_valid && pf_st_valid[I] &&
            (pf_st_expect[I*LINE_W+:LINE_W] == tr_line);
        assign match_live[stream] = match[stream] && pf_st_live[I];
        assign victim[stream] = (pf_st_age[I*AGE_W+:AGE_W] == OLDEST[AGE_W-1:0]);
      end

      // Advance one matching stream, live ones first, or replace the least recently used
      always @* begin
        advance  = {P_PF_STREAMS{1'b0}};
        replace  = {P_PF_STREAMS{1'b0}};
        used_age = {AGE_W{1'b0}};
        for (s = P_PF_STREAMS - 1; s >= 0; s = s - 1) begin
          if (match[s]) advance = STREAM_ONE << s;
        end
        if (|match_live) begin
          advance = {P_PF_STREAMS{1'b0}};
          for (s = P_PF_STREAMS - 1; s >= 0; s = s - 1) begin
            if (match_live[s]) advance = STREAM_ONE << s;
          end
        end
        if (tr_valid && !(|match)) replace = victim;
        for (s = 0; s < P_PF_STREAMS; s = s + 1) begin
          if (advance[s] || replace[s])
            used_age = used_age | pf_st_age[(core*P_PF_STREAMS+s)*AGE_W+:AGE_W];
        end
      end

      for (stream = 0; stream < P_PF_STREAMS; stream = stream + 1) begin : g_stream
        localparam I = core * P_PF_STREAMS + stream;
        localparam [31:0] RESET_AGE = P_PF_STREAMS - 1 - stream;

        wire [REGION_W-1:0] st_region = pf_st_region[I*REGION_W+:REGION_W];
        wire [LINE_W-1:0] fetch = pf_st_fetch[I*LINE_W+:LINE_W];
        wire [PF_DIST_W-1:0] count = pf_st_count[I*PF_DIST_W+:PF_DIST_W];
        wire [AGE_W-1:0] age = pf_st_age[I*AGE_W+:AGE_W];
        wire [LINE_W-1:0] first = pf_first[st_region*LINE_W+:LINE_W];
        wire [LINE_W-1:0] last = pf_last[st_region*LINE_W+:LINE_W];
        wire [LINE_W-1:0] fetch_step = (fetch == last) ? first : fetch + LINE_ONE;
        wire [LINE_W-1:0] read_next = tr_next[st_region*LINE_W+:LINE_W];
        wire issue = pf_grant[I];
        wire [SLICE_W-1:0] slice;

        // Find the home slice of the fetch pointer
        isl_slice_hash #(
            .P_SLICES(P_SLICES),
            .P_PA    (P_PA)
        ) u_hash (
            .hash_line (fetch),
            .hash_slice(slice)
        );

        assign pf_st_slice[I*SLICE_W+:SLICE_W] = slice;
        assign pf_want[I] = pf_st_live[I] && (count < pf_act_dist);
        assign pf_go[I] = pf_want[I] && fe_pq_ready[slice] &&
            !bw_hold[slice*PARTS+pf_st_part[I*PART_W+:PART_W]];

        // Update the stream
        // An issue in the cycle of an advance counts first, so the read takes back the line
        // just issued when nothing else was ahead of it.
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pf_st_valid[I] <= 1'b0;
            pf_st_live[I] <= 1'b0;
            pf_st_region[I*REGION_W+:REGION_W] <= {REGION_W{1'b0}};
            pf_st_expect[I*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
            pf_st_fetch[I*LINE_W+:LINE_W] <= {LINE_W{1'b0}};
            pf_st_count[I*PF_DIST_W+:PF_DIST_W] <= {PF_DIST_W{1'b0}};
            pf_st_part[I*PART_W+:PART_W] <= {PART_W{1'b0}};
            pf_st_age[I*AGE_W+:AGE_W] <= RESET_AGE[AGE_W-1:0];
          end else if (pf_commit) begin
            pf_st_valid[I] <= 1'b0;
            pf_st_live[I] <= 1'b0;
            pf_st_count[I*PF_DIST_W+:PF_DIST_W] <= {PF_DIST_W{1'b0}};
            pf_st_age[I*AGE_W+:AGE_W] <= RESET_AGE[AGE_W-1:0];
          end else begin
            if (replace[stream]) begin
              pf_st_valid[I] <= 1'b1;
              pf_st_live[I] <= 1'b0;
              pf_st_region[I*REGION_W+:REGION_W] <= tr_region;
              pf_st_expect[I*LINE_W+:LINE_W] <= tr_next[tr_region*LINE_W+:LINE_W];
              pf_st_fetch[I*LINE_W+:LINE_W] <= tr_next[tr_region*LINE_W+:LINE_W];
              pf_st_count[I*PF_DIST_W+:PF_DIST_W] <= {PF_DIST_W{1'b0}};
              pf_st_part[I*PART_W+:PART_W] <= pf_tr_part_d1[core*PART_W+:PART_W];
            end else if (advance[stream]) begin
              pf_st_live[I] <= 1'b1;
              pf_st_expect[I*LINE_W+:LINE_W] <= read_next;
              pf_st_part[I*PART_W+:PART_W] <= pf_tr_part_d1[core*PART_W+:PART_W];
              if (issue) begin
                pf_st_fetch[I*LINE_W+:LINE_W] <= fetch_step;
              end else if (count == {PF_DIST_W{1'b0}}) begin
                pf_st_fetch[I*LINE_W+:LINE_W] <= read_next;
              end else begin
                pf_st_count[I*PF_DIST_W+:PF_DIST_W] <= count - COUNT_ONE;
              end
            end else if (issue) begin
              pf_st_fetch[I*LINE_W+:LINE_W] <= fetch_step;
              pf_st_count[I*PF_DIST_W+:PF_DIST_W] <= count + COUNT_ONE;
            end

            // Move the used stream to the front
            if (advance[stream] || replace[stream]) begin
              pf_st_age[I*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
            end else if (tr_valid && (age < used_age)) begin
              pf_st_age[I*AGE_W+:AGE_W] <= age + 1'b1;
            end
          end
        end
      end
    end
  endgenerate

  // Pick one stream that can go
  isl_rr_arb #(
      .N(STREAMS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .arb_req    (pf_go),
      .arb_gnt    (pf_grant),
      .arb_advance(1'b1)
  );

  // Hand the picked line to its slice
  integer i;

  always @* begin
    pf_pq_valid = {P_SLICES{1'b0}};
    pf_pq_addr  = {LINE_W{1'b0}};
    pf_pq_part  = {PART_W{1'b0}};
    for (i = 0; i < STREAMS; i = i + 1) begin
      if (pf_grant[i]) begin
        pf_pq_valid = pf_pq_valid | (SLICE_ONE << pf_st_slice[i*SLICE_W+:SLICE_W]);
        pf_pq_addr  = pf_pq_addr | pf_st_fetch[i*LINE_W+:LINE_W];
        pf_pq_part  = pf_pq_part | pf_st_part[i*PART_W+:PART_W];
      end
    end
    pf_cnt_issue = |pf_grant;
  end

endmodule
