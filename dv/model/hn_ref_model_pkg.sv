// Layer reference model

package hn_ref_model_pkg;

  localparam int KIND_CONV = 0;
  localparam int KIND_DEPTHWISE = 1;
  localparam int ACT_MODE_NONE = 0;
  localparam int ACT_MODE_RELU = 1;
  localparam int ACT_MODE_RELU6 = 2;
  localparam int POOL_MODE_NONE = 0;
  localparam int POOL_MODE_MAX = 1;
  localparam int POOL_MODE_AVG = 2;

  class hn_ref_layer;
    // Shape
    int in_height;
    int in_width;
    int in_channels;
    int out_channels;
    int out_height;
    int out_width;
    int kind;
    int filter_rows;
    int filter_cols;
    int stride;
    int pad_top;
    int pad_left;

    // Post-processing
    int act_mode;
    int act_max;
    int pool_mode;
    bit residual_enable;

    // Tensors, HWC and MRSC order
    byte activation[];
    byte weight[];
    int bias[];
    int scale[];
    int shift[];
    byte residual[];

    // Name of the layer whose result is this layer's input, if any
    string input_from;

    // Results
    int acc[];
    byte result[];
    int result_height;
    int result_width;

    function int input_at(int y, int x, int c);
      if (y < 0 || y >= in_height || x < 0 || x >= in_width) return 0;
      return int'(activation[(y*in_width+x)*in_channels+c]);
    endfunction

    function int weight_at(int m, int r, int s, int c);
      if (kind == KIND_DEPTHWISE) return int'(weight[(m*filter_rows+r)*filter_cols+s]);
      return int'(weight[((m*filter_rows+r)*filter_cols+s)*in_channels+c]);
    endfunction

    // Accumulate with 32-bit wrap
    function void accumulate();
      acc = new[out_height * out_width * out_channels];
      for (int y = 0; y < out_height; y++) begin
        for (int x = 0; x < out_width; x++) begin
          for (int m = 0; m < out_channels; m++) begin
            int sum;
            sum = 0;
            for (int r = 0; r < filter_rows; r++) begin
              for (int s = 0; s < filter_cols; s++) begin
                int iy;
                int ix;
                iy = y * stride + r - pad_top;
                ix = x * stride + s - pad_left;
                if (kind == KIND_DEPTHWISE) begin
                  sum += weight_at(m, r, s, 0) * input_at(iy, ix, m);
                end else begin
                  for (int c = 0; c < in_channels; c++) begin
                    sum += weight_at(m, r, s, c) * input_at(iy, ix, c);
                  end
                end
              end
            end
            acc[(y*out_width+x)*out_channels+m] = sum;
          end
        end
      end
    endfunction

    // Apply bias, scale, shift, residual, saturation and activation to one value
    function int post_value(int value, int m, int y, int x);
      int t;
      longint p;
      longint v;
      t = value + bias[m];
      p = longint'(t) * longint'(scale[m]);
      if (shift[m] != 0) v = (p + (64'sd1 <<< (shift[m] - 1))) >>> shift[m];
      else v = p;
      if (residual_enable) v = v + longint'(residual[(y*out_width+x)*out_channels+m]);
      if (v > 127) v = 127;
      if (v < -128) v = -128;
      if (act_mode == ACT_MODE_RELU || act_mode == ACT_MODE_RELU6) begin
        if (v < 0) v = 0;
      end
      if (act_mode == ACT_MODE_RELU6) begin
        if (v > longint'(act_max)) v = longint'(act_max);
      end
      return int'(v);
    endfunction

    function void run();
      int activated[];
      accumulate();
      activated = new[out_height * out_width * out_channels];
      for (int y = 0; y < out_height; y++) begin
        for (int x = 0; x < out_width; x++) begin
          for (int m = 0; m < out_channels; m++) begin
            int index;
            index = (y * out_width + x) * out_channels + m;
            activated[index] = post_value(acc[index], m, y, x);
          end
        end
      end

      // Pool 2x2 stride 2
      if (pool_mode == POOL_MODE_NONE) begin
        result_height = out_height;
        result_width = out_width;
        result = new[activated.size()];
        foreach (activated[i]) result[i] = byte'(activated[i]);
      end else begin
        result_height = out_height / 2;
        result_width = out_width / 2;
        result = new[result_height * result_width * out_channels];
        for (int y = 0; y < result_height; y++) begin
          for (int x = 0; x < result_width; x++) begin
            for (int m = 0; m < out_channels; m++) begin
              int values [4];
              int pooled;
              for (int j = 0; j < 4; j++) begin
                values[j] = activated[((2*y+j/2)*out_width+2*x+j%2)*out_channels+m];
              end
              if (pool_mode == POOL_MODE_MAX) begin
                pooled = values[0];
                for (int j = 1; j < 4; j++) if (values[j] > pooled) pooled = values[j];
              end else begin
                pooled = (values[0] + values[1] + values[2] + values[3] + 2) >>> 2;
              end
              result[(y*result_width+x)*out_channels+m] = byte'(pooled);
            end
          end
        end
      end
    endfunction

    // Write tensors and accumulators for an independent recomputation
    function void dump(string path);
      int file;
      file = $fopen(path, "w");
      if (file == 0) begin
        $error("cannot write %s", path);
        return;
      end
      $fdisplay(file, "shape %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", kind, in_height,
                in_width, in_channels, out_channels, filter_rows, filter_cols, stride, pad_top,
                pad_left, out_height, out_width);
      $fwrite(file, "input");
      foreach (activation[i]) $fwrite(file, " %0d", activation[i]);
      $fwrite(file, "\nweight");
      foreach (weight[i]) $fwrite(file, " %0d", weight[i]);
      $fwrite(file, "\nacc");
      foreach (acc[i]) $fwrite(file, " %0d", acc[i]);
      $fwrite(file, "\n");

      // Post-processing and result, when the layer ran through them
      if (result.size() > 0 && bias.size() == out_channels) begin
        $fdisplay(file, "post %0d %0d %0d %0d", act_mode, act_max, pool_mode, residual_enable);
        $fwrite(file, "bias");
        foreach (bias[i]) $fwrite(file, " %0d", bias[i]);
        $fwrite(file, "\nscale");
        foreach (scale[i]) $fwrite(file, " %0d", scale[i]);
        $fwrite(file, "\nshift");
        foreach (shift[i]) $fwrite(file, " %0d", shift[i]);
        if (residual_enable) begin
          $fwrite(file, "\nresidual");
          foreach (residual[i]) $fwrite(file, " %0d", residual[i]);
        end
        $fwrite(file, "\nresult");
        foreach (result[i]) $fwrite(file, " %0d", result[i]);
        $fwrite(file, "\n");
      end
      if (input_from != "") $fdisplay(file, "from %s", input_from);
      $fclose(file);
    endfunction
  endclass

endpackage
