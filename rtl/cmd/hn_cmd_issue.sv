// DMA command issue

module hn_cmd_issue
  import hn_pkg::*;
  import hn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Descriptor fetch
    input  logic                     fetch_request,
    output logic                     fetch_grant,
    input  hn_seq_t                  fetch_seq,
    input  logic    [AXI_ADDR_W-1:0] fetch_address,

    // Weight stream
    input  logic                     weights_request,
    output logic                     weights_grant,
    input  hn_seq_t                  weights_seq,
    input  logic    [AXI_ADDR_W-1:0] weights_address,
    input  logic    [          31:0] weights_bytes,

    // Semaphore read
    input  logic                     sem_read_request,
    output logic                     sem_read_grant,
    input  hn_seq_t                  sem_read_seq,
    input  logic    [AXI_ADDR_W-1:0] sem_read_address,

    // Tile load and store, built from the descriptor store
    input  logic                        load_request,
    output logic                        load_grant,
    input  hn_seq_t                     load_seq,
    input  logic    [       SLOT_W-1:0] load_slot,
    input  logic    [$clog2(LOADS)-1:0] load_xfer,
    input  logic                        store_request,
    output logic                        store_grant,
    input  hn_seq_t                     store_seq,
    input  logic    [       SLOT_W-1:0] store_slot,

    // Semaphore write
    input  logic                     signal_request,
    output logic                     signal_grant,
    input  hn_seq_t                  signal_seq,
    input  logic    [AXI_ADDR_W-1:0] signal_address,
    input  logic    [          31:0] signal_value,

    // Record write
    input  logic                        record_request,
    output logic                        record_grant,
    input  hn_seq_t                     record_seq,
    input  logic       [AXI_ADDR_W-1:0] record_address,
    input  hn_record_t                  record_payload,

    // Descriptor store reads
    output logic                       ram_read_valid,
    output logic [DESC_RAM_ADDR_W-1:0] ram_read_addr,
    output logic                       ram_read_parity,
    input  logic                       ram_data_valid,
    input  logic                       ram_data_for_issue,
    input  logic [     AXI_DATA_W-1:0] ram_data,

    // Addresses of issued commands, for fault records

    // DMA
    output logic              cmd_dma_read_valid,
    input  logic              dma_cmd_read_ready,
    output hn_dma_read_cmd_t  cmd_dma_read_cmd,
    output logic              cmd_dma_write_valid,
    input  logic              dma_cmd_write_ready,
    output hn_dma_write_cmd_t cmd_dma_write_cmd,
    output logic              busy
);

  localparam int LoadW = $clog2(LOADS);
  localparam int PartW = $clog2(XFER_BEATS + 1);

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_READ,
    BUILD_COLLECT,
    BUILD_READY
  } build_state_e;

  // Build one transfer at a time: three beats read from the store
  build_state_e build_state_q;
  logic build_store_q;
  logic [SLOT_W-1:0] build_slot_q;
  logic [LoadW-1:0] build_xfer_q;
  hn_seq_t build_seq_q;
  logic [PartW-1:0] read_part_q;
  logic [PartW-1:0] data_part_q;
  logic [XFER_BEATS-1:0][AXI_DATA_W-1:0] build_beats_q;
  hn_xfer_t build_xfer;
  logic build_start_store;
  logic build_start_load;
  logic build_taken;
  logic [DESC_BEAT_W-1:0] first_beat;

  assign build_start_store = (build_state_q == BUILD_IDLE) && store_request && !clear;
  assign build_start_load = (build_state_q == BUILD_IDLE) && !store_request && load_request && !clear;
  assign first_beat = build_store_q ?
      DESC_BEAT_W'(XFER_FIRST_BEAT + XFER_STORE * XFER_BEATS) :
      DESC_BEAT_W'(XFER_FIRST_BEAT + int'(build_xfer_q) * XFER_BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_state_q <= BUILD_IDLE;
      read_part_q   <= '0;
      data_part_q   <= '0;
      build_store_q <= 1'b0;
    end else if (clear) begin
      build_state_q <= BUILD_IDLE;
      read_part_q   <= '0;
      data_part_q   <= '0;
      build_store_q <= 1'b0;
    end else begin
      case (build_state_q)
        BUILD_IDLE: begin
          if (build_start_store || build_start_load) begin
            build_state_q <= BUILD_READ;
            build_store_q <= build_start_store;
            read_part_q   <= '0;
            data_part_q   <= '0;
          end
        end
        BUILD_READ: begin
          read_part_q <= read_part_q + 1'b1;
          if (read_part_q == PartW'(XFER_BEATS - 1)) begin
            build_state_q <= BUILD_COLLECT;
          end
        end
        BUILD_COLLECT: begin
          if (data_part_q == PartW'(XFER_BEATS)) begin
            build_state_q <= BUILD_READY;
          end
        end
        BUILD_READY: begin
          if (build_taken) begin
            build_state_q <= BUILD_IDLE;
          end
        end
      endcase
      if (ram_data_valid && ram_data_for_issue) begin
        data_part_q <= data_part_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_start_store) begin
      build_slot_q <= store_slot;
      build_xfer_q <= '0;
      build_seq_q  <= store_seq;
    end else if (build_start_load) begin
      build_slot_q <= load_slot;
      build_xfer_q <= load_xfer;
      build_seq_q  <= load_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_data_valid && ram_data_for_issue) begin
      build_beats_q[data_part_q[1:0]] <= ram_data;
    end
  end

  assign ram_read_valid = (build_state_q == BUILD_READ) && !clear;
  assign ram_read_addr = {build_slot_q, first_beat + DESC_BEAT_W'(read_part_q)};
  assign ram_read_parity = build_seq_q.desc[PURPOSE_W+SLOT_W];
  assign build_xfer = build_beats_q;

  // Read command register
  logic read_valid_q;
  hn_dma_read_cmd_t read_cmd_q;
  logic read_free;
  logic load_ready;

  assign read_free = !read_valid_q || dma_cmd_read_ready;
  assign load_ready = (build_state_q == BUILD_READY) && !build_store_q;
  assign fetch_grant = read_free && fetch_request && !clear;
  assign weights_grant = read_free && weights_request && !fetch_request && !clear;
  assign sem_read_grant = read_free && sem_read_request && !fetch_request && !weights_request &&
      !clear;
  assign load_grant = read_free && load_ready && !fetch_request && !weights_request &&
      !sem_read_request && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (clear) begin
      read_valid_q <= 1'b0;
    end else if (read_free) begin
      read_valid_q <= fetch_grant | weights_grant | sem_read_grant | load_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (read_free) begin
      read_cmd_q <= '0;
      if (fetch_grant) begin
        read_cmd_q.kind <= DMA_READ_DESC;
        read_cmd_q.seq <= fetch_seq;
        read_cmd_q.xfer.address <= 64'(fetch_address);
        read_cmd_q.bytes <= 32'(DESC_BYTES);
      end else if (weights_grant) begin
        read_cmd_q.kind <= DMA_READ_WEIGHTS;
        read_cmd_q.seq <= weights_seq;
        read_cmd_q.xfer.address <= 64'(weights_address);
        read_cmd_q.bytes <= weights_bytes;
      end else if (sem_read_grant) begin
        read_cmd_q.kind <= DMA_READ_SEM;
        read_cmd_q.seq <= sem_read_seq;
        read_cmd_q.xfer.address <= 64'(sem_read_address);
        read_cmd_q.bytes <= 32'd4;
      end else if (load_grant) begin
        read_cmd_q.kind <= DMA_READ_TILE;
        read_cmd_q.seq  <= build_seq_q;
        read_cmd_q.xfer <= build_xfer;
      end
    end
  end

  assign cmd_dma_read_valid = read_valid_q;
  assign cmd_dma_read_cmd   = read_cmd_q;

  // Write command register
  logic write_valid_q;
  hn_dma_write_cmd_t write_cmd_q;
  logic write_free;
  logic store_ready;

  assign write_free   = !write_valid_q || dma_cmd_write_ready;
  assign store_ready  = (build_state_q == BUILD_READY) && build_store_q;
  assign store_grant  = write_free && store_ready && !clear;
  assign signal_grant = write_free && signal_request && !store_ready && !clear;
  assign record_grant = write_free && record_request && !store_ready && !signal_request && !clear;
  assign build_taken  = load_grant || store_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else if (clear) begin
      write_valid_q <= 1'b0;
    end else if (write_free) begin
      write_valid_q <= store_grant | signal_grant | record_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (write_free) begin
      write_cmd_q <= '0;
      if (store_grant) begin
        write_cmd_q.kind <= DMA_WRITE_TILE;
        write_cmd_q.seq  <= build_seq_q;
        write_cmd_q.xfer <= build_xfer;
      end else if (signal_grant) begin
        write_cmd_q.kind <= DMA_WRITE_SEM;
        write_cmd_q.seq <= signal_seq;
        write_cmd_q.xfer.address <= 64'(signal_address);
        write_cmd_q.payload <= 256'(signal_value);
        write_cmd_q.payload_bytes <= 6'd4;
      end else if (record_grant) begin
        write_cmd_q.kind <= DMA_WRITE_RECORD;
        write_cmd_q.seq <= record_seq;
        write_cmd_q.xfer.address <= 64'(record_address);
        write_cmd_q.payload <= record_payload;
        write_cmd_q.payload_bytes <= 6'(RECORD_BYTES);
      end
    end
  end

  assign cmd_dma_write_valid = write_valid_q;
  assign cmd_dma_write_cmd = write_cmd_q;

  assign busy = read_valid_q || write_valid_q || (build_state_q != BUILD_IDLE);

endmodule
