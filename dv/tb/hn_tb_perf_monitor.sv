// Bank, feeder, output-stage and pass-change cycle monitors

package hn_tb_perf_pkg;
  import hn_pkg::*;

  // What a cluster's post-processing port does in one cycle
  typedef enum byte {
    OUT_SENT,
    OUT_EMPTY,
    OUT_HELD_LANES,
    OUT_HELD_WRITE
  } hn_tb_out_class_e;

  // First and last product, activation flit and weight flit of each pass at one PE
  class hn_tb_pe_passes;
    bit product_seen;
    bit product_parity;
    int product_pass;
    bit act_seen;
    bit act_parity;
    int act_pass;
    bit weight_seen;
    bit weight_parity;
    int weight_pass;
    longint first_product[$];
    longint last_product[$];
    longint first_act[$];
    longint last_act[$];
    longint first_weight[$];
    longint last_weight[$];

    static function void mark(ref longint first[$], ref longint last[$], input int pass,
                              input longint now);
      while (first.size() <= pass) begin
        first.push_back(-1);
        last.push_back(-1);
      end
      if (first[pass] < 0) first[pass] = now;
      last[pass] = now;
    endfunction

    // Number the passes by the parity changes seen since the first product or flit
    function void product(bit parity, longint now);
      if (!product_seen) begin
        product_seen   = 1'b1;
        product_parity = parity;
      end else if (parity != product_parity) begin
        product_parity = parity;
        product_pass++;
      end
      mark(first_product, last_product, product_pass, now);
    endfunction

    function void act(bit parity, longint now);
      if (!act_seen) begin
        act_seen   = 1'b1;
        act_parity = parity;
      end else if (parity != act_parity) begin
        act_parity = parity;
        act_pass++;
      end
      mark(first_act, last_act, act_pass, now);
    endfunction

    function void weight(bit parity, longint now);
      if (!weight_seen) begin
        weight_seen   = 1'b1;
        weight_parity = parity;
      end else if (parity != weight_parity) begin
        weight_parity = parity;
        weight_pass++;
      end
      mark(first_weight, last_weight, weight_pass, now);
    endfunction
  endclass

  // Cycles of one layer at the post-processing ports, the write ports and the PEs
  class hn_tb_pass_counts;
    bit enabled;
    longint first_feed = -1;
    longint last_write = -1;
    longint out_start[MAX_CLUSTERS];
    hn_tb_out_class_e out_class[MAX_CLUSTERS][$];
    longint param_reads[MAX_CLUSTERS][$];
    longint write_accepted[MAX_MESH_DIM][$];
    longint write_refused[MAX_MESH_DIM][$];
    int write_bank[MAX_MESH_DIM][longint];
    hn_tb_pe_passes pe[MAX_CLUSTERS][PES_PER_CLUSTER];

    function new();
      foreach (pe[c, p]) pe[c][p] = new();
      foreach (out_start[c]) out_start[c] = -1;
    endfunction

    function void feed(longint now);
      if (first_feed < 0) first_feed = now;
    endfunction

    function void write(longint now);
      last_write = now;
    endfunction

    function void param_read(int cluster, longint now);
      param_reads[cluster].push_back(now);
    endfunction

    function void write_port(int group, longint now, bit accepted, int bank);
      if (accepted) write_accepted[group].push_back(now);
      else write_refused[group].push_back(now);
      write_bank[group][now] = bank;
    endfunction

    function void out_mark(int cluster, longint now, hn_tb_out_class_e value);
      if (out_start[cluster] < 0) out_start[cluster] = now;
      out_class[cluster].push_back(value);
    endfunction

    function bit in_window(longint now);
      return now >= first_feed && now <= last_write;
    endfunction

    // Cycles of the cluster's pairs inside the window
    function void pair_cycles(int cluster, ref longint pairs[$]);
      pairs.delete();
      foreach (out_class[cluster][i]) begin
        if (out_class[cluster][i] == OUT_SENT && in_window(out_start[cluster] + i))
          pairs.push_back(out_start[cluster] + i);
      end
    endfunction

    function int count_in_window(ref longint stamps[$]);
      int count;
      count = 0;
      foreach (stamps[i]) if (in_window(stamps[i])) count++;
      return count;
    endfunction

    // Print where each cluster's cycles go, and the pass changes; return the number of errors
    function int report(string what, int passes, int pass_pairs);
      longint window;
      int errors;
      int clusters;
      longint totals[8];
      longint starts[5];
      longint first_pass_lanes;
      longint gaps[int][$];
      longint drains[int][$];
      longint fills[int][$];
      longint idles[int][$];
      longint waits[int][$];
      longint lates[int][$];
      int last_cluster;
      longint last_pair_seen;
      string line;
      errors = 0;
      window = last_write - first_feed + 1;
      $display("%s: pass-change counts over the %0d-cycle window from edge %0d to %0d", what,
               window, first_feed, last_write);
      $display(
          "%s: cluster: pairs, fill, no pair at pass changes, no pair in passes, held by lanes, held by write ports, drain, and each pass change",
          what);
      foreach (totals[i]) totals[i] = 0;
      foreach (starts[i]) starts[i] = 0;
      first_pass_lanes = 0;
      clusters = 0;
      last_cluster = -1;
      last_pair_seen = -1;
      for (int c = 0; c < MAX_CLUSTERS; c++) begin
        longint pairs[$];
        longint fill;
        longint drain;
        longint change_empty;
        longint pass_empty;
        longint held_lanes;
        longint held_write;
        longint sum;
        pair_cycles(c, pairs);
        if (pairs.size() == 0) continue;
        clusters++;
        if (pairs.size() != passes * pass_pairs) begin
          $display("%s: cluster %0d sent %0d pairs, expected %0d", what, c, pairs.size(),
                   passes * pass_pairs);
          errors++;
          continue;
        end
        fill  = pairs[0] - first_feed;
        drain = last_write - pairs[$];

        // Split the fill at the first product and the first-pass weights
        begin
          longint first_product;
          longint weight_first;
          longint weight_last;
          first_product = -1;
          weight_first  = -1;
          weight_last   = -1;
          for (int p = 0; p < PES_PER_CLUSTER; p++) begin
            if (pe[c][p].first_product.size() > 0
                && (first_product < 0 || pe[c][p].first_product[0] < first_product))
              first_product = pe[c][p].first_product[0];
            if (pe[c][p].first_weight.size() > 0) begin
              if (weight_first < 0 || pe[c][p].first_weight[0] < weight_first)
                weight_first = pe[c][p].first_weight[0];
              if (pe[c][p].last_weight[0] > weight_last) weight_last = pe[c][p].last_weight[0];
            end
          end
          starts[3] += weight_first - first_feed;
          starts[4] += weight_last - first_feed;
          starts[0] += first_product - first_feed;
          starts[1] += pairs[0] - first_product;
          foreach (param_reads[c][i]) if (param_reads[c][i] < pairs[0]) starts[2]++;
        end
        if (pairs[$] > last_pair_seen) begin
          last_pair_seen = pairs[$];
          last_cluster   = c;
        end

        // Sort the cycles between the first and the last pair
        change_empty = 0;
        pass_empty   = 0;
        held_lanes   = 0;
        held_write   = 0;
        for (longint now = pairs[0]; now <= pairs[$]; now++) begin
          hn_tb_out_class_e value;
          int done;
          value = out_class[c][now-out_start[c]];
          done  = 0;
          for (int k = 1; k < passes; k++) if (now > pairs[k*pass_pairs-1]) done = k;
          case (value)
            OUT_EMPTY: begin
              if (done > 0 && now < pairs[done*pass_pairs]) change_empty++;
              else pass_empty++;
            end
            OUT_HELD_LANES: begin
              held_lanes++;
              if (now < pairs[pass_pairs]) first_pass_lanes++;
            end
            OUT_HELD_WRITE: held_write++;
            default: ;
          endcase
        end
        sum = pairs.size() + fill + change_empty + pass_empty + held_lanes + held_write + drain;
        if (sum != window) begin
          $display("%s: cluster %0d cycles add up to %0d, not %0d", what, c, sum, window);
          errors++;
        end
        totals[0] += pairs.size();
        totals[1] += fill;
        totals[2] += change_empty;
        totals[3] += pass_empty;
        totals[4] += held_lanes;
        totals[5] += held_write;
        totals[6] += drain;
        line = "";
        for (int k = 1; k < passes; k++) begin
          longint gap;
          gap = pairs[k*pass_pairs] - pairs[k*pass_pairs-1] - 1;
          gaps[k-1].push_back(gap);
          line = {line, $sformatf(" %0d", gap)};
        end
        $display("%s: cluster %2d: %0d, %0d, %0d, %0d, %0d, %0d, %0d, changes%s", what, c,
                 pairs.size(), fill, change_empty, pass_empty, held_lanes, held_write, drain, line);

        // Follow each pass change from the PEs to the output stage
        for (int k = 1; k < passes; k++) begin
          longint last_product;
          longint first_product;
          longint idle_sum;
          longint wait_sum;
          longint late;
          int pes;
          last_product = -1;
          first_product = -1;
          idle_sum = 0;
          wait_sum = 0;
          late = 0;
          pes = 0;
          for (int p = 0; p < PES_PER_CLUSTER; p++) begin
            if (pe[c][p].first_product.size() <= k || pe[c][p].first_act.size() <= k) continue;
            pes++;
            if (pe[c][p].last_weight.size() > k
                && pe[c][p].last_weight[k] - pe[c][p].last_product[k-1] > late)
              late = pe[c][p].last_weight[k] - pe[c][p].last_product[k-1];
            if (pe[c][p].last_product[k-1] > last_product)
              last_product = pe[c][p].last_product[k-1];
            if (first_product < 0 || pe[c][p].first_product[k] < first_product)
              first_product = pe[c][p].first_product[k];
            idle_sum += pe[c][p].first_product[k] - pe[c][p].last_product[k-1] - 1;
            wait_sum += pe[c][p].first_act[k] - pe[c][p].last_product[k-1] - 1;
          end
          if (pes == 0) continue;
          drains[k-1].push_back(pairs[k*pass_pairs-1] - last_product);
          fills[k-1].push_back(pairs[k*pass_pairs] - first_product);
          idles[k-1].push_back(idle_sum / pes);
          waits[k-1].push_back(wait_sum / pes);
          lates[k-1].push_back(late);
        end
      end
      if (clusters == 0) begin
        $display("%s: no cluster sent a pair in the window", what);
        return errors + 1;
      end
      $display(
          "%s: mean of %0d clusters: %0.1f pairs, fill %0.1f, no pair at pass changes %0.1f, no pair in passes %0.1f, held by lanes %0.1f, held by write ports %0.1f, drain %0.1f",
          what, clusters, real'(totals[0]) / clusters, real'(totals[1]) / clusters,
          real'(totals[2]) / clusters, real'(totals[3]) / clusters, real'(totals[4]) / clusters,
          real'(totals[5]) / clusters, real'(totals[6]) / clusters);
      $display("%s: held by lanes in pass 0, mean %0.1f", what, real'(first_pass_lanes) / clusters);
      $display("%s: cluster %0d sends the last pair, %0d cycles before the window ends", what,
               last_cluster, last_write - last_pair_seen);
      $display(
          "%s: fill, means: first feeder read to the cluster's first product %0.1f, first product to first pair %0.1f, parameter reads before the first pair %0.1f",
          what, real'(starts[0]) / clusters, real'(starts[1]) / clusters,
          real'(starts[2]) / clusters);
      $display(
          "%s: fill, means: first feeder read to the cluster's first pass-0 weight flit %0.1f and to its last %0.1f",
          what, real'(starts[3]) / clusters, real'(starts[4]) / clusters);

      // Summarize each pass change over the clusters
      $display(
          "%s: pass change: cycles without a pair (min/mean/max); means over clusters of the cluster's last product to its last pair, PE idle, PE wait for its first flit, latest weight flit after the last product, first product to first pair",
          what);
      for (int k = 0; k < passes - 1; k++) begin
        $display("%s: pass %0d to %0d: %s; %0.1f, %0.1f, %0.1f, %0.1f, %0.1f", what, k, k + 1,
                 spread(gaps[k]), mean(drains[k]), mean(idles[k]), mean(waits[k]), mean(lates[k]),
                 mean(fills[k]));
      end

      // Write ports and parameter reads
      line = "";
      foreach (write_accepted[g]) begin
        int written;
        int refused;
        if (write_accepted[g].size() == 0) continue;
        written = count_in_window(write_accepted[g]);
        refused = count_in_window(write_refused[g]);
        line = {line, $sformatf(" row %0d %0d/%0d", g, written, refused)};
      end
      $display("%s: write ports, words written / cycles refused by the bank:%s", what, line);
      foreach (write_refused[g]) begin
        int by[MAX_MESH_DIM];
        int other;
        if (write_refused[g].size() == 0) continue;
        foreach (by[h]) by[h] = 0;
        other = 0;
        foreach (write_refused[g][i]) begin
          longint now;
          bit found;
          now = write_refused[g][i];
          if (!in_window(now)) continue;
          found = 1'b0;
          foreach (write_bank[h]) begin
            if (h == g || !write_bank[h].exists(now)) continue;
            if (write_bank[h][now] == write_bank[g][now]) begin
              by[h]++;
              found = 1'b1;
            end
          end
          if (!found) other++;
        end
        line = "";
        foreach (by[h]) begin
          if (h != g && write_accepted[h].size() != 0)
            line = {line, $sformatf(" row %0d %0d,", h, by[h])};
        end
        $display(
            "%s: write port of row %0d refused while the same bank was asked by%s another requester %0d",
            what, g, line, other);
      end
      line = "";
      foreach (param_reads[c]) begin
        if (param_reads[c].size() == 0) continue;
        line = {line, $sformatf(" %0d:%0d", c, count_in_window(param_reads[c]))};
      end
      $display("%s: parameter reads by lane pair:%s", what, line);
      return errors;
    endfunction

    static function real mean(longint values[$]);
      longint sum;
      sum = 0;
      foreach (values[i]) sum += values[i];
      return values.size() > 0 ? real'(sum) / values.size() : 0.0;
    endfunction

    static function string spread(longint values[$]);
      longint low;
      longint high;
      low  = values.size() > 0 ? values[0] : 0;
      high = low;
      foreach (values[i]) begin
        if (values[i] < low) low = values[i];
        if (values[i] > high) high = values[i];
      end
      return $sformatf("%0d/%0.1f/%0d", low, mean(values), high);
    endfunction
  endclass

  class hn_tb_perf_globals;
    static hn_tb_pass_counts counts;
  endclass

endpackage

module hn_tb_bank_monitor
  import hn_pkg::*;
  import hn_tb_directed_pkg::*;
#(
    parameter int PORTS = 22
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [GB_BANKS-1:0]            bank_open,
    input logic [GB_BANKS-1:0][PORTS-1:0] bank_port_request
);

  // Count busy banks and banks that refuse a request in the same cycle. Write through the static
  // handle, because the simulator drops a block whose only effect is a write through a local copy.
  always @(posedge clk) begin
    if (rst_n && hn_tb_directed_globals::buffer != null
        && hn_tb_directed_globals::buffer.enabled) begin
      hn_tb_directed_globals::buffer.span++;
      for (int b = 0; b < GB_BANKS; b++) begin
        if (bank_open[b] && bank_port_request[b] != '0)
          hn_tb_directed_globals::buffer.bank_busy[b]++;
        if (bank_open[b] && $countones(bank_port_request[b]) > 1)
          hn_tb_directed_globals::buffer.bank_conflict[b]++;
      end
    end
  end

endmodule

module hn_tb_feeder_monitor
  import hn_tb_directed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic gbuf_valid,
    input logic gbuf_ready,
    input logic issue_valid,
    input logic credit_ok,
    input logic row_wait,
    input logic mesh_valid,
    input logic mesh_ready
);

  int slot = -1;

  // Take a counter slot once the buffer monitor has made the counts
  always @(posedge clk) begin
    hn_tb_buffer_counts counts;
    counts = hn_tb_directed_globals::buffer;
    if (counts != null && slot < 0) slot = counts.add_feeder();
    if (rst_n && counts != null && counts.enabled && slot >= 0) begin
      if (busy) counts.feeder_busy[slot]++;
      if (gbuf_valid && !gbuf_ready) counts.feeder_buffer_wait[slot]++;
      if (issue_valid && !credit_ok) counts.feeder_credit_wait[slot]++;
      if (row_wait) counts.feeder_row_wait[slot]++;
      if (mesh_valid && !mesh_ready) counts.feeder_mesh_wait[slot]++;
    end
  end

endmodule

module hn_tb_out_monitor
  import hn_tb_directed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic post_valid,
    input logic post_ready,
    input logic chain_out_valid,
    input logic chain_out_ready,
    input logic spill_valid,
    input logic spill_ready
);

  int slot = -1;

  always @(posedge clk) begin
    hn_tb_buffer_counts counts;
    logic valid;
    logic fire;
    counts = hn_tb_directed_globals::buffer;
    if (counts != null && slot < 0) slot = counts.add_output();
    valid = post_valid | chain_out_valid | spill_valid;
    fire = (post_valid & post_ready) | (chain_out_valid & chain_out_ready) | (spill_valid & spill_ready);
    if (rst_n && counts != null && counts.enabled && slot >= 0) begin
      if (valid) counts.out_valid[slot]++;
      if (fire) counts.out_pairs[slot]++;
      if (valid && !fire) counts.out_wait[slot]++;
    end
  end

endmodule

module hn_tb_lane_monitor
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_tb_perf_pkg::*;
#(
    parameter int MESH_DIM = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic       [MESH_DIM-1:0] cluster_valid,
    input logic       [MESH_DIM-1:0] cluster_ready,
    input logic       [MESH_DIM-1:0] word_valid,
    input logic       [MESH_DIM-1:0] param_read_valid,
    input logic       [MESH_DIM-1:0] param_read_ready,
    input logic                      write_valid,
    input logic                      write_ready,
    input hn_gb_req_t                write_req
);

  int group;

  // Find the cluster row from the instance path
  initial begin
    string path;
    path  = $sformatf("%m");
    group = hn_tb_name_index(path, "gen_group[");
    if (group < 0) $error("lane monitor cannot place itself: %s", path);
  end

  // Sort each cycle of a cluster's port. A held pair counts against the write port when the lane
  // pair's packer holds a word that the port has not yet written.
  always @(posedge clk) begin
    hn_tb_pass_counts counts;
    longint now;
    counts = hn_tb_perf_globals::counts;
    if (rst_n && counts != null && counts.enabled && group >= 0) begin
      now = hn_tb_edge();
      for (int p = 0; p < MESH_DIM; p++) begin
        int cluster;
        cluster = group * MESH_DIM + p;
        if (!cluster_valid[p]) counts.out_mark(cluster, now, OUT_EMPTY);
        else if (cluster_ready[p]) counts.out_mark(cluster, now, OUT_SENT);
        else if (word_valid[p]) counts.out_mark(cluster, now, OUT_HELD_WRITE);
        else counts.out_mark(cluster, now, OUT_HELD_LANES);
        if (param_read_valid[p] && param_read_ready[p]) counts.param_read(cluster, now);
      end
      if (write_valid)
        counts.write_port(group, now, write_ready, int'(region_locate(
                          write_req.region, write_req.index).bank));
    end
  end

endmodule

module hn_tb_window_monitor
  import hn_tb_base_pkg::*;
  import hn_tb_perf_pkg::*;
#(
    parameter int FEEDERS  = 8,
    parameter int MESH_DIM = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [ FEEDERS-1:0] feeder_valid,
    input logic [ FEEDERS-1:0] feeder_ready,
    input logic [MESH_DIM-1:0] write_valid,
    input logic [MESH_DIM-1:0] write_ready
);

  // Take the window from the first feeder read to the last output word at the buffer ports
  always @(posedge clk) begin
    hn_tb_pass_counts counts;
    counts = hn_tb_perf_globals::counts;
    if (rst_n && counts != null && counts.enabled) begin
      if ((feeder_valid & feeder_ready) != '0) counts.feed(hn_tb_edge());
      if ((write_valid & write_ready) != '0) counts.write(hn_tb_edge());
    end
  end

endmodule

module hn_tb_pass_monitor
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_tb_perf_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           act_take,
    input hn_flit_t       act_flit,
    input logic           act_pass_parity,
    input logic           weight_take,
    input hn_flit_t       weight_flit,
    input logic     [2:0] mac_lanes
);

  int   cluster;
  int   pe;
  logic read_parity;

  // Find the PE from the instance path
  initial begin
    string path;
    path = $sformatf("%m");
    cluster = hn_tb_name_index(path, "g_cluster[");
    pe = hn_tb_name_index(path, "g_pe[");
    if (cluster < 0 || pe < 0) $error("pass monitor cannot place itself: %s", path);
  end

  // Give each product the pass of the read a cycle before it
  always @(posedge clk) begin
    hn_tb_pass_counts counts;
    counts = hn_tb_perf_globals::counts;
    if (rst_n && counts != null && counts.enabled && cluster >= 0 && pe >= 0) begin
      if (mac_lanes != 0) counts.pe[cluster][pe].product(read_parity, hn_tb_edge());
      if (act_take) counts.pe[cluster][pe].act(act_flit.tag.pass_parity, hn_tb_edge());
      if (weight_take) counts.pe[cluster][pe].weight(weight_flit.tag.pass_parity, hn_tb_edge());
    end
    read_parity = act_pass_parity;
  end

endmodule

`ifndef HN_GATE_SIM

bind hn_gbuf hn_tb_bank_monitor #(
    .PORTS(PORTS)
) u_tb_bank_monitor (
    .clk              (clk),
    .rst_n            (rst_n),
    .bank_open        (bank_open),
    .bank_port_request(bank_port_request)
);

bind hn_feeder hn_tb_feeder_monitor u_tb_feeder_monitor (
    .clk        (clk),
    .rst_n      (rst_n),
    .busy       (busy),
    .gbuf_valid (gbuf_valid),
    .gbuf_ready (gbuf_ready),
    .issue_valid(issue_valid),
    .credit_ok  (credit_ok),
    .row_wait   (issue_valid & credit_ok & ~row_ok),
    .mesh_valid (mesh_valid),
    .mesh_ready (mesh_ready)
);

bind hn_cluster_out hn_tb_out_monitor u_tb_out_monitor (
    .clk            (clk),
    .rst_n          (rst_n),
    .post_valid     (post_valid),
    .post_ready     (post_ready),
    .chain_out_valid(chain_out_valid),
    .chain_out_ready(chain_out_ready),
    .spill_valid    (spill_valid),
    .spill_ready    (spill_ready)
);

bind hn_post_group hn_tb_lane_monitor #(
    .MESH_DIM(MESH_DIM)
) u_tb_lane_monitor (
    .clk             (clk),
    .rst_n           (rst_n),
    .cluster_valid   (cluster_valid),
    .cluster_ready   (cluster_ready),
    .word_valid      (word_valid),
    .param_read_valid(param_read_valid),
    .param_read_ready(param_read_ready),
    .write_valid     (write_valid),
    .write_ready     (write_ready),
    .write_req       (write_req)
);

bind hn_top hn_tb_window_monitor #(
    .FEEDERS ($bits(feeder_gbuf_valid)),
    .MESH_DIM($bits(post_gbuf_write_valid))
) u_tb_window_monitor (
    .clk         (clk),
    .rst_n       (rst_n_sync),
    .feeder_valid(feeder_gbuf_valid),
    .feeder_ready(gbuf_feeder_ready),
    .write_valid (post_gbuf_write_valid),
    .write_ready (gbuf_post_write_ready)
);

bind hn_pe hn_tb_pass_monitor u_tb_pass_monitor (
    .clk            (clk),
    .rst_n          (rst_n),
    .act_take       (act_take),
    .act_flit       (act_flit),
    .act_pass_parity(act_pass_parity),
    .weight_take    (weight_take | preload_take),
    .weight_flit    (weight_flit),
    .mac_lanes      (mac_lanes)
);

`endif
