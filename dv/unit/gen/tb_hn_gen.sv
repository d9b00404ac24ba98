// Layer generator test

module tb_hn_gen;
  import hn_pkg::*;
  import hn_tb_base_pkg::*;
  import hn_mapping_model_pkg::*;
  import hn_tb_case_pkg::*;
  import hn_tb_layer_pkg::*;

  int passed;
  int failed;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // Draw chained jobs as the top-level random tests do, and run every layer through the mapping
  // interpreter against the reference model
  function automatic void run_jobs(hn_tb_rng rng, int mesh_dim, bit folds, int jobs);
    hn_tb_rs_coverage coverage;
    longint unsigned arena;
    string prefix;
    int layers;
    int wide;

    // Tally only, because the design runs own the covergroups
    coverage = new((mesh_dim == 4 ? 0 : 2) + (folds ? 1 : 0));
    coverage.sample_groups = 1'b0;
    layers = 0;
    wide = 0;
    arena = 64'h1000_0000;
    prefix = $sformatf("mesh %0dx%0d%s:", mesh_dim, mesh_dim, folds ? " folded" : "");
    // Add up to three jobs for the required kinds that the steered jobs left out
    for (int j = 0; j < jobs + 3; j++) begin
      hn_tb_rs_case source;
      bit added;
      int count;
      added = j >= jobs;
      if (added && !coverage.plan_added_job()) break;
      count = rng.range(3, 6);
      if (added) begin
        if (count <= coverage.added_kinds.size()) count = coverage.added_kinds.size() + 1;
        $display("%s job %0d added for %0d missing kinds", prefix, j, coverage.added_kinds.size());
      end
      source = null;
      for (int i = 0; i < count; i++) begin
        hn_tb_rs_case layer_case;
        bit [7:0] descriptor[];
        hn_mapping_model interpreter;
        int act_wanted;
        int weight_wanted;
        int kind_wanted;
        bit kind_required;
        int int4_wanted;
        int errors;

        // Solve the layer on the previous result, asking for what no layer has had yet, or with
        // the planned kind of an added job
        kind_required = 1'b0;
        if (added) kind_required = coverage.choose_added_kind(i, kind_wanted, int4_wanted);
        else coverage.choose_kind(i == 0, kind_wanted, int4_wanted);
        coverage.choose_modes(source, act_wanted, weight_wanted);
        layer_case = hn_tb_rs_new_layer(
            $sformatf(
                "gen_%0d_%0d_j%0d_d%0d", mesh_dim, folds, j, i
            ),
            rng,
            mesh_dim,
            folds,
            folds && i == 0,
            source,
            act_wanted,
            weight_wanted,
            i == count - 1 ? 1 + j % 2 : -1,
            kind_wanted,
            int4_wanted,
            -1,
            kind_required
        );
        check(layer_case != null, $sformatf("%s job %0d layer %0d generated", prefix, j, i));
        if (layer_case == null) break;
        layer_case.fill(rng);
        coverage.sample(layer_case, source);
        if (layer_case.out_width >= 14) wide++;

        // Interpret its descriptor
        layer_case.build_weights(rng);
        layer_case.place_regions(rng, 0, 1'b0);
        layer_case.place_memory(rng, arena);
        layer_case.build_descriptor(descriptor);
        interpreter = new();
        interpreter.run(descriptor, layer_case.input_words, layer_case.weight_stream, mesh_dim);
        errors = interpreter.compare(layer_case.model.acc, layer_case.height, layer_case.width,
                                     layer_case.out_channels);
        check(errors == 0, $sformatf(
              "%s: mapping interpreter agrees with the model (%0d errors)", layer_case.name, errors
              ));
        $display("%s job %0d layer %0d of %0d: %s", prefix, j, i + 1, count, layer_case.describe());
        check(hn_tb_rs_fallback_fits(rng, mesh_dim, layer_case), $sformatf(
              "%s: the fallback layer fits its result", layer_case.name));
        source = layer_case;
        layers++;
      end
    end

    // Report and check the reach
    coverage.report(prefix);
    check(wide > 0, $sformatf("%s %0d layers of 14 or more pixels wide", prefix, wide));
    check(coverage.kinds_missing() == 0, $sformatf(
          "%s every required layer kind generated (%0d missing)", prefix, coverage.kinds_missing()
          ));
    check(coverage.modes_missing() == 0, $sformatf(
          "%s every delivery mode on both networks (%0d missing)", prefix, coverage.modes_missing()
          ));
  endfunction

  initial begin
    hn_tb_rng rng;
    longint unsigned seed;
    int jobs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 4;
    $display("gen: seed %0d, %0d jobs a configuration", seed, jobs);
    rng = new(seed);
    run_jobs(rng, 4, 1'b0, jobs);
    run_jobs(rng, 4, 1'b1, jobs);
    run_jobs(rng, 2, 1'b0, jobs);
    run_jobs(rng, 2, 1'b1, jobs);
    hn_tb_rs_report_solves("gen:");
    check(hn_tb_rs_choice::layers_missing == 0, "gen: every position of every job has a layer");
    $display("gen: %0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
