// Logical processor's view: what the voted op stream must do

typedef enum int {
  EXP_OKAY,
  EXP_SLVERR,
  EXP_TAIL
} exp_rsp_e;

// Outcome of one program op
class qtm_expect_op;
  int index;
  qtm_pio_op op;
  bit exec;
  bit halt;
  bit [NumSlices-1:0] live;
  bit [NumSlices-1:0] joining;
  bit [NumSlices-1:0] voted_out;
  vote_e outcome;
  qtm_packet pkt;
  bit [PioDataWidth-1:0] read_value;
  bit read_err;

  // Ring consumer index after the op, and whether a consumer write took effect
  bit [15:0] consumer;
  bit consumer_moved;
endclass

// A join the test starts at an op boundary: no op executes while it starts, and a join that is dropped
// (a write timeout) leaves before the next op. Without a marker the commit makes it fail.
class qtm_join_plan;
  int slice;
  int start_before;
  bit dropped;
  bit marker;
endclass

class qtm_ref_model;
  qtm_env_cfg cfg;
  qtm_coverage cov;

  // Inputs: the program, each slice's own op list and the slices that fall silent
  qtm_pio_op plan[$];
  qtm_pio_op slice_ops[NumSlices][$];
  int absent_from[NumSlices] = '{-1, -1, -1};

  // Joins in the order the test starts them; a slice that joins becomes live after its commit op
  qtm_join_plan joins[$];
  int join_at[NumSlices] = '{-1, -1, -1};
  int join_commits[$];
  int join_failures[$];

  // Outputs
  qtm_expect_op outcomes[$];
  qtm_packet packets[NumPeers][$];
  int packet_op[NumPeers][$];
  exp_rsp_e slice_expect[NumSlices][$];
  bit [NumSlices-1:0] final_live;
  bit halt;
  int halt_op = -1;

  byte unsigned image[NumPeers][bit [FabAddrWidth-1:0]];
  bit [PioDataWidth-1:0] scratch;

  function void plan_join(int slice, int start_before, bit dropped, bit marker);
    qtm_join_plan entry = new();
    entry.slice = slice;
    entry.start_before = start_before;
    entry.dropped = dropped;
    entry.marker = marker;
    joins.push_back(entry);
  endfunction

  function new(qtm_env_cfg cfg, qtm_coverage cov);
    this.cfg = cfg;
    this.cov = cov;
  endfunction

  static function byte unsigned initial_byte(bit [NodeWidth-1:0] node, bit [FabAddrWidth-1:0] addr);
    return 8'(addr[7:0] * 8'd7 + addr[15:8] + node);
  endfunction

  function byte unsigned remote_byte(int peer, bit [FabAddrWidth-1:0] addr);
    if (image[peer].exists(addr)) return image[peer][addr];
    return initial_byte(cfg.peer_node[peer], addr);
  endfunction

  function int count(bit [NumSlices-1:0] mask);
    return $countones(mask);
  endfunction

  // Take slices out; too few left for the policy halts instead
  function bit vote_out(ref bit [NumSlices-1:0] live, input bit [NumSlices-1:0] leaving);
    bit [NumSlices-1:0] left = live & ~leaving;
    if (count(left) == 0 || (count(left) == 1 && count(live) >= 2 && !cfg.allow_simplex)) return 0;
    live = left;
    return 1;
  endfunction

  // Lookups by op index, so that long programs predict in linear time
  qtm_pio_op copies_by_index[NumSlices][longint];
  qtm_expect_op outcome_by_index[int];

  function qtm_pio_op copy_of(int slice, int index, bit extra);
    longint key = 2 * longint'(index) + extra;
    if (copies_by_index[slice].exists(key)) return copies_by_index[slice][key];
    return null;
  endfunction

  // Execute one voted op against the remote images
  function void execute(qtm_expect_op result, bit [NumSlices-1:0] live);
    qtm_pio_op op = result.op;
    byte unsigned bytes[$];
    result.exec = 1;
    if (op.is_bad()) return;
    case (op.kind)
      OP_WRITE, OP_IRQ: begin
        qtm_packet pkt = new();
        op.payload(bytes);
        pkt.dst = op.dst_node;
        pkt.src = cfg.hub_node;
        pkt.ptype = op.kind == OP_WRITE ? PKT_WRITE : PKT_INTERRUPT;
        pkt.len = LenWidth'(bytes.size());
        pkt.addr = op.remote_addr;
        pkt.payload = bytes;
        if (op.kind == OP_WRITE) foreach (bytes[i]) image[op.peer][op.remote_addr+i] = bytes[i];
        result.pkt = pkt;
      end
      OP_READ: begin
        qtm_packet pkt = new();
        pkt.dst = op.dst_node;
        pkt.src = cfg.hub_node;
        pkt.ptype = PKT_READ_REQ;
        pkt.len = LenWidth'(op.nbytes);
        pkt.addr = op.remote_addr;
        result.pkt = pkt;
        result.read_value = '0;
        for (int i = 0; i < op.nbytes; i++)
          result.read_value[8*(op.remote_addr[2:0]+i)+:8] = remote_byte(op.peer, op.remote_addr + i);
      end
      OP_LOC_WRITE: begin
        if (op.loc_reg == LOC_SCRATCH)
          for (int b = 0; b < PioStrbWidth; b++) if (op.strb[b]) scratch[8*b+:8] = op.data[8*b+:8];
      end
      OP_LOC_READ: begin
        result.read_value = '0;
        case (op.loc_reg)
          LOC_SCRATCH: result.read_value = scratch;
          LOC_HUB_ID: begin
            result.read_value[qtm_reg_pkg::LocHubIdIdLsb+:32] = qtm_reg_pkg::IdValue;
            result.read_value[qtm_reg_pkg::LocHubIdNodeLsb+:8] = cfg.hub_node;
            result.read_value[qtm_reg_pkg::LocHubIdLiveLsb+:3] = live;
          end
          LOC_UNLISTED: result.read_err = 1;
          default: ;
        endcase
      end
      default: ;
    endcase
    if (result.pkt != null) begin
      packets[op.peer].push_back(result.pkt);
      packet_op[op.peer].push_back(result.index);
    end
  endfunction

  // A lone op of one slice: voted out, or executed in the cases the rules allow
  function bit lone_op(int slice, ref bit [NumSlices-1:0] live, input qtm_pio_op op);
    int other = -1;
    qtm_expect_op result = new();
    for (int s = 0; s < NumSlices; s++) if (live[s] && s != slice) other = s;
    result.index = -1;
    result.op = op;
    result.live = live;
    case (count(live))
      3: begin
        result.voted_out[slice] = 1;
        result.outcome = VOTE_LONE_OUT;
        if (!vote_out(live, result.voted_out)) result.halt = 1;
      end
      2: begin
        if (cfg.probation[slice] && !cfg.probation[other]) begin
          result.voted_out[slice] = 1;
          result.outcome = VOTE_PROBATION;
          if (!vote_out(live, result.voted_out)) result.halt = 1;
        end else if (cfg.probation[other] && !cfg.probation[slice]) begin
          result.voted_out[other] = 1;
          result.outcome = VOTE_PROBATION;
          if (!vote_out(live, result.voted_out)) result.halt = 1;
          else execute(result, live);
        end else begin
          result.halt = 1;
          result.outcome = VOTE_HALT;
        end
      end
      default: begin
        result.outcome = VOTE_SIMPLEX;
        execute(result, live);
      end
    endcase
    if (cov != null) cov.sample_vote(result.outcome, count(result.live));
    return result.halt;
  endfunction

  function void vote_op(qtm_expect_op result, ref bit [NumSlices-1:0] live);
    qtm_pio_op copies[NumSlices];
    int present[$];
    result.live = live;
    for (int s = 0; s < NumSlices; s++) begin
      copies[s] = null;
      if (!live[s]) continue;
      if (absent_from[s] >= 0 && result.index >= absent_from[s] && !(join_at[s] >= 0 && result.index > join_at[s]))
        continue;
      copies[s] = copy_of(s, result.index, 0);
      if (copies[s] != null) present.push_back(s);
    end
    case (count(live))
      3: begin
        if (present.size() == 3 && copies[0].same_vote(copies[1]) && copies[0].same_vote(copies[2])) begin
          result.op = copies[0];
          result.outcome = VOTE_AGREE;
        end else begin
          int winner = -1;
          for (int a = 0; a < NumSlices; a++)
            for (int b = a + 1; b < NumSlices; b++)
              if (copies[a] != null && copies[a].same_vote(copies[b]) && winner < 0) winner = a;
          if (winner < 0 && present.size() == 2) begin
            int slice_a = present[0];
            int slice_b = present[1];

            // Two copies differ and the third is absent: the absent slice goes for skew, then the two
            // copies take the two-live rule
            for (int s = 0; s < NumSlices; s++) if (live[s] && copies[s] == null) result.voted_out[s] = 1;
            if (cfg.probation[slice_a] != cfg.probation[slice_b]) begin
              int bad = cfg.probation[slice_a] ? slice_a : slice_b;
              result.voted_out[bad] = 1;
              result.op = copies[bad == slice_a ? slice_b : slice_a];
              result.outcome = VOTE_PROBATION;
            end else begin
              result.halt = 1;
              result.outcome = VOTE_HALT;
            end
          end else if (winner < 0) begin
            result.halt = 1;
            result.outcome = VOTE_HALT;
          end else begin
            result.op = copies[winner];
            for (int s = 0; s < NumSlices; s++)
              if (!copies[winner].same_vote(copies[s])) result.voted_out[s] = 1;
            result.outcome = present.size() == 3 ? VOTE_MAJORITY : VOTE_LAG_OUT;
          end
        end
      end
      2: begin
        int first = present.size() > 0 ? present[0] : -1;
        int slice_a = -1;
        int slice_b = -1;
        for (int s = 0; s < NumSlices; s++) if (live[s]) begin
          if (slice_a < 0) slice_a = s;
          else slice_b = s;
        end
        if (present.size() == 2 && copies[slice_a].same_vote(copies[slice_b])) begin
          result.op = copies[slice_a];
          result.outcome = VOTE_AGREE;
        end else if (cfg.probation[slice_a] != cfg.probation[slice_b]) begin
          int bad = cfg.probation[slice_a] ? slice_a : slice_b;
          int good = bad == slice_a ? slice_b : slice_a;
          result.voted_out[bad] = 1;
          result.outcome = VOTE_PROBATION;
          result.op = copies[good];
          if (copies[good] == null) result.halt = 1;
        end else begin
          result.halt = 1;
          result.outcome = VOTE_HALT;
        end
        if (first < 0) result.halt = 1;
      end
      default: begin
        result.op = present.size() != 0 ? copies[present[0]] : null;
        result.outcome = VOTE_SIMPLEX;
      end
    endcase
    if (result.op != null && result.op.is_bad() && result.outcome == VOTE_AGREE) result.outcome = VOTE_ERR_OP;
    if (!result.halt && result.voted_out != 0 && !vote_out(live, result.voted_out)) result.halt = 1;
    if (!result.halt && result.op != null) execute(result, live);
    if (cov != null) cov.sample_vote(result.outcome, count(result.live));
  endfunction

  // Walk the program once; call after the slices' op lists are set
  function void predict();
    bit [NumSlices-1:0] live = cfg.live_mask;
    bit [NumSlices-1:0] joining = '0;
    int out_at[NumSlices] = '{-1, -1, -1};
    int next_join = 0;
    qtm_join_plan active = null;
    outcomes.delete();
    join_at = '{-1, -1, -1};
    join_commits.delete();
    join_failures.delete();
    foreach (packets[p]) begin
      packets[p].delete();
      packet_op[p].delete();
    end
    foreach (image[p]) image[p].delete();
    scratch = 0;
    halt = 0;
    halt_op = -1;
    outcome_by_index.delete();
    for (int s = 0; s < NumSlices; s++) begin
      copies_by_index[s].delete();
      for (int i = slice_ops[s].size() - 1; i >= 0; i--)
        copies_by_index[s][2*longint'(slice_ops[s][i].index)+slice_ops[s][i].extra] = slice_ops[s][i];
    end
    for (int k = 0; k < plan.size() && !halt; k++) begin
      qtm_expect_op result = new();

      // Start the joins due here; one that is refused or dropped leaves the masks as they were
      while (next_join < joins.size() && joins[next_join].start_before == k) begin
        qtm_join_plan entry = joins[next_join++];
        if (!live[entry.slice] && joining == 0 && !entry.dropped) begin
          joining[entry.slice] = 1;
          active = entry;
        end
      end
      result.joining = joining;

      for (int s = 0; s < NumSlices && !halt; s++) begin
        qtm_pio_op extra = copy_of(s, k, 1);
        bit [NumSlices-1:0] live_before = live;
        if (extra == null || !live[s]) continue;
        if (lone_op(s, live, extra)) begin
          halt = 1;
          halt_op = k;
        end
        for (int t = 0; t < NumSlices; t++) if (live_before[t] && !live[t] && out_at[t] < 0) out_at[t] = k;
      end
      if (halt) break;
      result.index = k;
      begin
        bit [NumSlices-1:0] live_before = live;
        vote_op(result, live);
        for (int t = 0; t < NumSlices; t++) if (live_before[t] && !live[t] && out_at[t] < 0) out_at[t] = k;
      end
      outcomes.push_back(result);
      outcome_by_index[result.index] = result;
      if (result.halt) begin
        halt = 1;
        halt_op = k;
      end

      // A voted write to JOIN commits the join in progress; it succeeds only with the marker
      if (!halt && result.exec && joining != 0 && result.op.kind == OP_LOC_WRITE && result.op.loc_reg == LOC_JOIN)
      begin
        join_commits.push_back(k);
        for (int s = 0; s < NumSlices; s++) begin
          if (!joining[s]) continue;
          if (active.marker) begin
            live[s] = 1;
            join_at[s] = k;
          end else begin
            join_failures.push_back(k);
          end
        end
        joining = '0;
      end
    end
    final_live = live;

    // Responses each slice must see, by position in its own list
    for (int s = 0; s < NumSlices; s++) begin
      slice_expect[s].delete();
      for (int i = 0; i < slice_ops[s].size(); i++) begin
        qtm_pio_op op = slice_ops[s][i];
        int k = op.index;
        exp_rsp_e value;
        if (!cfg.live_mask[s]) value = EXP_SLVERR;
        else if ((out_at[s] >= 0 && k >= out_at[s]) || (halt && k >= halt_op) || op.extra) value = EXP_TAIL;
        else if (op.is_bad()) value = EXP_SLVERR;
        else if (outcome_of(k) != null && outcome_of(k).read_err && !op.is_write()) value = EXP_SLVERR;
        else value = EXP_OKAY;
        slice_expect[s].push_back(value);
      end
    end
  endfunction

  // Ring indices in op order, once the run has fixed the producer values the hub returned and the values
  // of the consumer writes. A consumer write up to a producer value read before it must take effect, one
  // 0x4000 or more beyond the index must be ignored, and one in between cannot be predicted.
  function void resolve_ring(ref string problems[$]);
    bit [15:0] consumer = '0;
    bit [15:0] producer = '0;
    bit producer_read = 0;
    foreach (outcomes[i]) begin
      qtm_expect_op result = outcomes[i];
      qtm_pio_op op = result.op;
      result.consumer_moved = 0;
      if (result.exec && op != null && !op.is_bad()) begin
        if (op.kind == OP_LOC_READ && op.loc_reg == LOC_RING) result.read_value = PioDataWidth'(consumer);
        if (op.kind == OP_LOC_READ && op.loc_reg == LOC_RING_PRODUCER && cfg.ring_producer_seen.exists(result.index))
        begin
          bit [15:0] value = cfg.ring_producer_seen[result.index];
          if (producer_read && 16'(value - producer) >= 16'h8000)
            problems.push_back($sformatf("RING_PRODUCER read %0d at op %0d after %0d", value, result.index, producer));
          if (16'(consumer - value) != 0 && 16'(consumer - value) < 16'h8000)
            problems.push_back($sformatf("RING_PRODUCER read %0d at op %0d behind the consumer index %0d", value,
                                         result.index, consumer));
          producer = value;
          producer_read = 1;
          result.read_value = PioDataWidth'(value);
        end
        if (op.kind == OP_LOC_WRITE && op.loc_reg == LOC_RING && op.ring_software) begin
          bit [15:0] reached;
          bit [15:0] value;
          if (!cfg.ring_consumer_set.exists(result.index)) begin
            problems.push_back($sformatf("consumer write at op %0d executed, but no slice presented a value",
                                         result.index));
          end else begin
            value = cfg.ring_consumer_set[result.index];
            reached = op.ring_source >= 0 && cfg.ring_producer_seen.exists(op.ring_source) ?
                cfg.ring_producer_seen[op.ring_source] : '0;
            if (16'(value - consumer) <= 16'(reached - consumer)) begin
              result.consumer_moved = value != consumer;
              consumer = value;
            end else if (16'(value - consumer) < 16'h4000) begin
              problems.push_back($sformatf("consumer write of %0d at op %0d cannot be predicted from index %0d",
                                           value, result.index, consumer));
            end
          end
        end
      end
      result.consumer = consumer;
    end
  endfunction

  // Consumer index ahead of op index, after resolve_ring
  function bit [15:0] consumer_before(int index);
    bit [15:0] value = '0;
    foreach (outcomes[i]) begin
      if (outcomes[i].index >= index) break;
      value = outcomes[i].consumer;
    end
    return value;
  endfunction

  function qtm_expect_op outcome_of(int index);
    if (outcome_by_index.exists(index)) return outcome_by_index[index];
    return null;
  endfunction
endclass
