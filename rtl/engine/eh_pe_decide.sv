// F2 decision table of the protocol engine.
module eh_pe_decide
  import eh_pkg::*;
  import eh_pe_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input logic                          f2_valid,
    input f2_lookup_t                    lk,
    input logic       [     NUM_TRK-1:0] waiting,
    input logic                          int_free_valid,

    // REGISTERED STATE
    input logic       [     NUM_TRK-1:0] second,      // the tracker's broadcast is answered
    input logic       [     NUM_TRK-1:0] held,        // a broadcast answer said held
    input logic       [     NUM_TRK-1:0] line_in,     // dirty data of the broadcast is in the slot
    input logic       [MAX_CLUSTERS-1:0] fenced,
    input logic                          fenced_err,  // a cluster was fenced since the last ERR clear

    // FILTER UPDATE
    output f2_outcome_e               outcome,
    output logic                      wr_valid,
    output logic          [WAY_W-1:0] wr_way,
    output filter_entry_t             wr_entry,
    output logic                      plru_valid,

    // TRACKER TABLE
    output logic                   decided_valid,
    output logic                   park_valid,
    output logic                   park_err,
    output logic                   victim_valid,
    output logic [LINE_ADDR_W-1:0] victim_line,

    // FLOWS
    output logic       mem_rd_valid,
    output logic       launch_valid,
    output pe_launch_t launch,
    output pe_launch_t victim_launch
);

  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);

  function automatic logic [ACK_CNT_W-1:0] count_ones(input logic [MAX_CLUSTERS-1:0] bits);
    logic [ACK_CNT_W:0] sum;
    sum = '0;
    for (int i = 0; i < MAX_CLUSTERS; i++) begin
      sum = sum + (ACK_CNT_W + 1)'(bits[i]);
    end
    return ACK_CNT_W'(sum);
  endfunction

  // ---------------------------------------------------------------------------
  // LOOKUP
  // ---------------------------------------------------------------------------
  logic [ LINE_ADDR_W-1:0] line;
  logic [MAX_CLUSTERS-1:0] req_bit;
  logic [MAX_CLUSTERS-1:0] live_clusters;
  logic                    hit;
  logic                    is_unique;
  logic [MAX_CLUSTERS-1:0] presence;
  logic [MAX_CLUSTERS-1:0] others;
  logic                    owned_elsewhere;
  logic                    req_present;
  logic                    lost;
  logic                    req_fenced;

  assign line = line_of(lk.req.addr);
  assign req_bit = (lk.req.agent < AGENT_W'(NUM_CLUSTERS)) ? MAX_CLUSTERS'(1) << lk.req.agent[2:0] : '0;
  assign live_clusters = CLUSTER_MASK & ~fenced;

  // Only S and U ways count as hits, so an ERR way whose tag matches is never taken as the entry.
  // A U line of a fenced owner is lost and is no longer owned by anybody.
  assign hit = lk.hit && ((lk.hit_entry.state == FST_S) || (lk.hit_entry.state == FST_U));
  assign lost = hit && (lk.hit_entry.state == FST_U) && ((lk.hit_entry.presence & fenced & CLUSTER_MASK) != '0);
  assign is_unique = hit && (lk.hit_entry.state == FST_U) && !lost;
  assign presence = hit ? (lk.hit_entry.presence & live_clusters) : '0;
  assign req_fenced = (req_bit & fenced) != '0;

  assign others = presence & ~req_bit;
  assign owned_elsewhere = is_unique && (others != '0);
  assign req_present = (presence & req_bit) != '0;

  // ATOMIC ALIGNMENT
  logic aligned;

  assign aligned = lk.req.atomic_size ? (lk.req.addr[2:0] == '0) : (lk.req.addr[1:0] == '0);

  // ---------------------------------------------------------------------------
  // ERR WAYS
  // ---------------------------------------------------------------------------
  // The last ERR way of a set is kept until software clears it, so that every miss in the set goes on
  // broadcasting. Lines held by clusters whose entries were lost stay found that way however many ERR
  // ways have been taken for other lines.
  logic             err_set;
  logic             err_spare;
  logic [WAY_W-1:0] err_way;
  logic             second_pass;
  logic             held_any;
  logic             data_in;
  logic             bcast_op;
  logic             bcast;
  logic             poison_miss;

  assign err_set     = lk.err_ways != '0;
  assign err_spare   = (lk.err_ways & (lk.err_ways - NUM_WAYS'(1))) != '0;
  assign err_way     = lowest_way(lk.err_ways);
  assign second_pass = second[lk.trk];
  assign held_any    = held[lk.trk];
  assign data_in     = line_in[lk.trk];

  assign bcast_op = (lk.req.op == TOP_READ_SHARED) || (lk.req.op == TOP_READ_UNIQUE) ||
                    (lk.req.op == TOP_CLEAN_UNIQUE) || ((lk.req.op == TOP_ATOMIC) && aligned) ||
                    (lk.req.op == TOP_IO_READ) || (lk.req.op == TOP_IO_WRITE);
  assign bcast = bcast_op && !hit && err_set && !second_pass && !req_fenced;

  // A whole-line I/O write replaces whatever the lost line held, so only the other requests are poisoned.
  assign poison_miss = second_pass && !hit && err_set && fenced_err && !held_any &&
                       !((lk.req.op == TOP_IO_WRITE) && lk.req.io_full);

  // ---------------------------------------------------------------------------
  // WAY CHOICE
  // ---------------------------------------------------------------------------
  logic read_type;
  logic need_way;
  logic use_free;
  logic use_victim;
  logic use_err;
  logic free_err;
  logic held_err;
  logic no_way;
  logic cancel;
  logic park;
  logic proceed;

  assign read_type = (lk.req.op == TOP_READ_SHARED) || (lk.req.op == TOP_READ_UNIQUE) ||
                     (lk.req.op == TOP_CLEAN_UNIQUE);
  assign need_way = read_type && !hit && !bcast && !req_fenced;

  // A held answer puts the line into an ERR way. Without one an ERR way is taken only when nothing else is
  // left. The terms are kept flat, because the free way and the victim arrive late from the decoders.
  assign held_err   = second_pass && held_any && err_spare;
  assign no_way     = !lk.free_valid && !(lk.victim_valid && int_free_valid);
  assign use_err    = need_way && err_spare && (held_err || no_way);
  assign use_free   = need_way && !held_err && lk.free_valid;
  assign use_victim = need_way && !held_err && !lk.free_valid && lk.victim_valid && int_free_valid;
  assign free_err   = !read_type && !hit && held_err && !req_fenced;

  assign cancel  = waiting[lk.trk];
  assign park    = !cancel && need_way && no_way && !err_spare;
  assign proceed = f2_valid && !cancel && !park;

  always_comb begin
    if (hit) begin
      wr_way = lk.hit_way;
    end else if (use_err || free_err) begin
      wr_way = err_way;
    end else if (use_free) begin
      wr_way = lk.free_way;
    end else begin
      wr_way = lk.victim_way;
    end
  end

  // ---------------------------------------------------------------------------
  // FLOW TABLE
  // ---------------------------------------------------------------------------
  logic write_entry;

  always_comb begin
    launch            = '0;
    launch.flow       = lk.req.op;
    launch.snp_op     = SNP_INV;
    launch.dn_kind    = DN_COMP;
    launch.dn_state   = CST_I;
    write_entry       = 1'b0;
    wr_entry.tag      = tag_of(line);
    wr_entry.state    = FST_I;
    wr_entry.presence = '0;

    case (lk.req.op)
      TOP_READ_SHARED: begin
        write_entry       = 1'b1;
        wr_entry.state    = FST_S;
        wr_entry.presence = presence | req_bit;
        launch.comp_ack   = 1'b1;
        launch.dn_on_data = 1'b1;
        launch.dn_kind    = DN_COMP_DATA;
        launch.dn_state   = CST_SC;
        if (owned_elsewhere) begin
          launch.snp         = 1'b1;
          launch.snp_op      = SNP_FWD_SHARED;
          launch.snp_targets = others;
          launch.fwd         = 1'b1;
          launch.fwd_write   = 1'b1;
        end else begin
          launch.mem_rd = 1'b1;
        end
      end

      TOP_READ_UNIQUE, TOP_CLEAN_UNIQUE: begin
        write_entry       = 1'b1;
        wr_entry.state    = FST_U;
        wr_entry.presence = req_bit;
        launch.comp_ack   = 1'b1;
        launch.dn_state   = CST_UC;
        if (owned_elsewhere) begin
          launch.snp         = 1'b1;
          launch.snp_op      = SNP_FWD_UNIQUE;
          launch.snp_targets = others;
          launch.fwd         = 1'b1;
          launch.dn_on_data  = 1'b1;
          launch.dn_kind     = DN_COMP_DATA;
        end else begin
          launch.snp         = others != '0;
          launch.snp_targets = others;
          launch.inv_relay   = 1'b1;
          launch.dn_ack      = count_ones(others);
          if ((lk.req.op == TOP_CLEAN_UNIQUE) && req_present) begin
            launch.dn_now  = 1'b1;
            launch.dn_kind = DN_COMP;
          end else begin
            launch.mem_rd     = 1'b1;
            launch.dn_on_data = 1'b1;
            launch.dn_kind    = DN_COMP_DATA;
          end
        end
      end

      TOP_WRITE_BACK, TOP_EVICT: begin
        write_entry = hit;
        wr_entry.presence = (is_unique && req_present) ? '0 : others;
        wr_entry.state = (is_unique && req_present) || (others == '0) ? FST_I : lk.hit_entry.state;
        launch.dn_now = 1'b1;
        if (lk.req.op == TOP_WRITE_BACK) begin
          launch.dn_kind = DN_DBID_RESP;
          launch.wb_data = 1'b1;
        end else begin
          launch.dn_kind  = DN_COMP;
          launch.dn_state = CST_I;
        end
      end

      // The operand lands in beat 0 of the slot, so the snoops and the memory read that bring the
      // line in are posted only after it. A misaligned atomic is answered with an error and
      // changes nothing. After a broadcast the operand is already in and every cluster snooped.
      TOP_ATOMIC: begin
        launch.dn_now  = !second_pass;
        launch.dn_kind = DN_DBID_RESP;
        launch.operand = !second_pass;
        if (aligned) begin
          write_entry        = hit;
          launch.atomic      = 1'b1;
          launch.atomic_rd   = !is_unique && !second_pass;
          launch.mem_rd      = second_pass;
          launch.snp_op      = is_unique ? SNP_UNIQUE : SNP_INV;
          launch.snp_targets = second_pass ? '0 : presence;
        end
      end

      TOP_IO_READ: begin
        launch.io_read = 1'b1;
        if (is_unique) begin
          write_entry        = 1'b1;
          wr_entry.state     = FST_S;
          wr_entry.presence  = presence;
          launch.snp         = 1'b1;
          launch.snp_op      = SNP_SHARED;
          launch.snp_targets = presence;
        end else begin
          launch.mem_rd = 1'b1;
        end
      end

      TOP_IO_WRITE: begin
        write_entry        = hit;
        launch.io_write    = 1'b1;
        launch.io_partial  = !lk.req.io_full;
        launch.snp         = presence != '0;
        launch.snp_op      = (!lk.req.io_full && is_unique) ? SNP_UNIQUE : SNP_INV;
        launch.snp_targets = presence;
      end

      default: begin
      end
    endcase

    // SNOOPS THAT CAN LOSE THE LINE
    launch.snp_owner = is_unique && (launch.snp || launch.atomic) && !launch.fwd && (launch.snp_op != SNP_INV);
    launch.wb_lost = (lk.req.op == TOP_WRITE_BACK) && ((is_unique && req_present) || (!hit && err_set));

    // ERR WAYS AND LOST LINES
    if (second_pass && data_in) begin
      launch.mem_rd = 1'b0;
      if (launch.dn_on_data) begin
        launch.dn_on_data = 1'b0;
        launch.dn_now     = 1'b1;
      end
    end

    if ((lost && !((lk.req.op == TOP_IO_WRITE) && lk.req.io_full)) || poison_miss) begin
      launch.lost = 1'b1;
      if (read_type) begin
        launch.mem_rd     = 1'b0;
        launch.dn_on_data = 1'b0;
        launch.dn_now     = 1'b1;
        launch.dn_kind    = DN_COMP_DATA;
      end
      if (launch.atomic) begin
        launch.mem_rd    = 1'b0;
        launch.atomic_rd = 1'b0;
      end
    end

    if (free_err) begin
      write_entry       = 1'b1;
      wr_entry.state    = FST_I;
      wr_entry.presence = '0;
    end

    if (bcast) begin
      write_entry        = 1'b0;
      launch             = '0;
      launch.flow        = lk.req.op;
      launch.bcast       = 1'b1;
      launch.dn_kind     = DN_COMP;
      launch.dn_state    = CST_I;
      launch.snp_op      = ((lk.req.op == TOP_IO_WRITE) && lk.req.io_full) ? SNP_INV : SNP_UNIQUE;
      launch.snp_targets = live_clusters &
          (((lk.req.op == TOP_CLEAN_UNIQUE) || (lk.req.op == TOP_ATOMIC)) ? '1 : ~req_bit);
      launch.snp         = launch.snp_targets != '0;

      // An atomic broadcasts only once its operand is in, so that the line lands over the operand.
      if (lk.req.op == TOP_ATOMIC) begin
        launch.snp     = 1'b0;
        launch.dn_now  = 1'b1;
        launch.dn_kind = DN_DBID_RESP;
        launch.operand = 1'b1;
      end
    end

    // A fenced requester is answered nothing, its lookup only settles the filter and the memory.
    if (req_fenced) begin
      write_entry     = hit && (lost || (lk.req.op == TOP_WRITE_BACK) || (lk.req.op == TOP_EVICT));
      launch          = '0;
      launch.flow     = lk.req.op;
      launch.dn_kind  = DN_COMP;
      launch.dn_state = CST_I;
      launch.lost     = lost || ((lk.req.op == TOP_WRITE_BACK) && !hit && err_set);
    end

    if (lost && (!read_type || req_fenced)) begin
      wr_entry.state    = FST_I;
      wr_entry.presence = '0;
      write_entry       = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // VICTIM
  // ---------------------------------------------------------------------------
  logic [MAX_CLUSTERS-1:0] victim_presence;

  assign victim_presence = lk.victim_entry.presence & live_clusters;
  assign victim_line     = {lk.victim_entry.tag, set_of(line)};

  always_comb begin
    victim_launch             = '0;
    victim_launch.flow        = TOP_VICTIM;
    victim_launch.dn_kind     = DN_COMP;
    victim_launch.dn_state    = CST_I;
    victim_launch.snp         = victim_presence != '0;
    victim_launch.snp_op      = (lk.victim_entry.state == FST_U) ? SNP_UNIQUE : SNP_INV;
    victim_launch.snp_targets = victim_presence;
    victim_launch.snp_owner   = lk.victim_entry.state == FST_U;
    victim_launch.lost        = (lk.victim_entry.state == FST_U) && ((lk.victim_entry.presence & fenced) != '0);
  end

  // ---------------------------------------------------------------------------
  // OUTCOME
  // ---------------------------------------------------------------------------
  always_comb begin
    if (cancel) begin
      outcome = F2_CANCEL;
    end else if (park) begin
      outcome = F2_PARK;
    end else begin
      outcome = F2_PROCEED;
    end
  end

  assign wr_valid      = proceed && write_entry;
  assign decided_valid = proceed && (hit || use_free || use_victim || use_err);
  assign plru_valid    = decided_valid && (read_type || (lk.req.op == TOP_IO_READ));
  assign park_valid    = f2_valid && park;
  assign park_err      = park_valid && err_set && !held_any && !lk.free_valid && !lk.victim_valid;
  assign victim_valid  = proceed && use_victim;
  assign mem_rd_valid  = proceed && launch.mem_rd && !launch.lost;
  assign launch_valid  = proceed;

endmodule
