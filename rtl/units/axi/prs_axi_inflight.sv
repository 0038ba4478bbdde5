module prs_axi_inflight
  import prs_pkg::*;
#(
    parameter  int SOURCES  = 7,
    parameter  int RELEASES = 3,
    localparam int ENTRY_W  = $clog2(INFLIGHT_ENTRIES)
) (
    input  logic                                              core_clk,
    input  logic                                              core_rst_n,
    // frame each requester offers, lowest source allocates first
    input  logic          [         SOURCES-1:0]              req_valid,
    input  logic          [         SOURCES-1:0][FRAME_W-1:0] req_frame,
    // lookup of the previous cycle's offer, which is still offered unless it was accepted
    output logic          [         SOURCES-1:0]              req_hit,
    output logic          [         SOURCES-1:0][ENTRY_W-1:0] req_entry,
    input  logic          [         SOURCES-1:0]              req_accept,
    // bursts leaving flight
    input  logic          [        RELEASES-1:0]              rel_valid,
    input  logic          [        RELEASES-1:0][ENTRY_W-1:0] rel_entry,
    output prs_inflight_t [INFLIGHT_ENTRIES-1:0]              axi_seq_inflight
);

  localparam int COUNT_W = $bits(axi_seq_inflight[0].count);

  logic [INFLIGHT_ENTRIES-1:0] valid_q;
  logic [INFLIGHT_ENTRIES-1:0][FRAME_W-1:0] frame_q;
  logic [INFLIGHT_ENTRIES-1:0][COUNT_W-1:0] count_q;
  logic [SOURCES-1:0][INFLIGHT_ENTRIES-1:0] offer_match_q;

  logic [INFLIGHT_ENTRIES-1:0][COUNT_W-1:0] count_next;
  // named for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INFLIGHT_ENTRIES-1:0][COUNT_W-1:0] count_inc;
  logic [INFLIGHT_ENTRIES-1:0][COUNT_W-1:0] count_dec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SOURCES-1:0] lookup_hit;
  logic [INFLIGHT_ENTRIES-1:0] requested;
  logic [SOURCES-1:0][INFLIGHT_ENTRIES-1:0] match;
  logic [INFLIGHT_ENTRIES-1:0] entry_update;
  logic alloc_valid;
  logic [ENTRY_W-1:0] alloc_entry;
  logic [FRAME_W-1:0] alloc_frame;

  // lookup of the offered frames
  always_comb begin
    lookup_hit = '0;
    requested  = '0;
    for (int source = 0; source < SOURCES; source++) begin
      for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
        match[source][entry] = valid_q[entry] && frame_q[entry] == req_frame[source];
        if (match[source][entry]) begin
          lookup_hit[source] = 1'b1;
          if (req_valid[source]) begin
            requested[entry] = 1'b1;
          end
        end
      end
    end
  end

  // a request must stay offered until it is accepted, so a hit registered for an offer that
  // was not accepted still holds for the same request in the next cycle. The ready of a port
  // therefore comes from flops, and the count path sees only the valid of an accepted request.
  // Every source offering the frame that takes a new entry counts that entry as its hit at once.
  for (genvar source = 0; source < SOURCES; source++) begin : g_offer
    logic [INFLIGHT_ENTRIES-1:0] offer_match;

    always_comb begin
      offer_match = match[source];
      if (alloc_valid && !lookup_hit[source] && req_frame[source] == alloc_frame) begin
        offer_match[alloc_entry] = 1'b1;
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        offer_match_q[source] <= '0;
      end else begin
        offer_match_q[source] <= (req_valid[source] && !req_accept[source]) ? offer_match : '0;
      end
    end

    always_comb begin
      req_hit[source]   = offer_match_q[source] != '0;
      req_entry[source] = '0;
      for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
        if (offer_match_q[source][entry]) begin
          req_entry[source] = req_entry[source] | ENTRY_W'(entry);
        end
      end
    end
  end

  // new frame into the lowest free entry, one per cycle
  always_comb begin
    logic found_source;
    logic found_entry;
    found_source = 1'b0;
    found_entry  = 1'b0;
    alloc_frame  = '0;
    alloc_entry  = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (!found_source && req_valid[source] && !lookup_hit[source]) begin
        found_source = 1'b1;
        alloc_frame  = req_frame[source];
      end
    end
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      if (!found_entry && !valid_q[entry]) begin
        found_entry = 1'b1;
        alloc_entry = ENTRY_W'(entry);
      end
    end
    alloc_valid = found_source && found_entry;
  end

  // counts; releases are taken off first and never exceed the count. An entry stays while its
  // count is not zero, a burst of it is accepted, or a request of its frame is offered, so a
  // registered hit always finds its entry and frame unchanged in the next cycle.
  logic [INFLIGHT_ENTRIES-1:0][COUNT_W-1:0] count_rest;
  logic [INFLIGHT_ENTRIES-1:0] accepted;

  always_comb begin
    for (int entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin
      logic [COUNT_W-1:0] increment;
      logic [COUNT_W-1:0] decrement;
      increment = '0;
      decrement = '0;
      accepted[entry] = 1'b0;
      for (int source = 0; source < SOURCES; source++) begin
        increment = increment + COUNT_W'(req_accept[source] && offer_match_q[source][entry]);
        accepted[entry] = accepted[entry] || (req_accept[source] && offer_match_q[source][entry]);
      end
      for (int release_index = 0; release_index < RELEASES; release_index++) begin
        if (rel_valid[release_index] && rel_entry[release_index] == ENTRY_W'(entry)) begin
          decrement = decrement + COUNT_W'(1);
        end
      end
      count_inc[entry] = increment;
      count_dec[entry] = decrement;
      count_rest[entry] = count_q[entry] - decrement;
      count_next[entry] = count_rest[entry] + increment;
      entry_update[entry] = valid_q[entry] || (alloc_valid && alloc_entry == ENTRY_W'(entry));
    end
  end

  for (genvar entry = 0; entry < INFLIGHT_ENTRIES; entry++) begin : g_entry
    logic allocate;
    assign allocate = alloc_valid && alloc_entry == ENTRY_W'(entry);

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        valid_q[entry] <= 1'b0;
        count_q[entry] <= '0;
      end else if (entry_update[entry]) begin
        valid_q[entry] <= allocate || count_rest[entry] != '0 || accepted[entry] || requested[entry];
        count_q[entry] <= allocate ? '0 : count_next[entry];
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        frame_q[entry] <= '0;
      end else if (allocate) begin
        frame_q[entry] <= alloc_frame;
      end
    end

    // an entry that only waits for its first burst is not shown
    assign axi_seq_inflight[entry].valid = valid_q[entry] && count_q[entry] != '0;
    assign axi_seq_inflight[entry].frame = frame_q[entry];
    assign axi_seq_inflight[entry].count = count_q[entry];
  end

endmodule
