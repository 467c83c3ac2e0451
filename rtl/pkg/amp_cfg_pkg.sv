// Amphora-CDE configuration package.
//
// The block ships in two configurations, selected by the integer parameter `Config` of
// amp_cde_top. Every size that differs between them is a function of that one number, so that
// a unit receives `Config` (or a value derived here) and nothing else can drift apart.
//
//   server   : four 8-byte match lanes, two inflate lanes, 64 queues, 256-bit AXI
//   bring-up : two 4-byte match lanes, one inflate lane, 4 queues, 128-bit AXI
//
// All functions are constant functions for use in parameter and localparam declarations.
package amp_cfg_pkg;

  // Configuration identifiers.
  localparam int unsigned ConfigServer = 0;
  localparam int unsigned ConfigBringup = 1;
  localparam int unsigned NumConfigs = 2;

  // Widths that are the same in both configurations.
  localparam int unsigned AxiAddrW = 48;
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiLenW = 8;
  localparam int unsigned AxiMaxBurstBeats = 8;
  localparam int unsigned AxilAddrW = 16;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned DescCacheEntries = 16;
  localparam int unsigned InflateHistBytes = 32768;
  localparam int unsigned CopyBytesPerCycle = 16;
  localparam int unsigned MaxLanesPerJob = 4;

  function automatic bit config_valid(int unsigned cfg);
    return cfg < NumConfigs;
  endfunction

  // Compression (match-search) lanes.
  function automatic int unsigned num_cmp_lanes(int unsigned cfg);
    return (cfg == ConfigBringup) ? 2 : 4;
  endfunction

  // Input bytes per cycle of one match-search lane (the window width W).
  function automatic int unsigned lane_bytes(int unsigned cfg);
    return (cfg == ConfigBringup) ? 4 : 8;
  endfunction

  function automatic int unsigned num_inf_lanes(int unsigned cfg);
    return (cfg == ConfigBringup) ? 1 : 2;
  endfunction

  function automatic int unsigned num_queues(int unsigned cfg);
    return (cfg == ConfigBringup) ? 4 : 64;
  endfunction

  function automatic int unsigned axi_data_w(int unsigned cfg);
    return (cfg == ConfigBringup) ? 128 : 256;
  endfunction

  // Hash table: entries (buckets) per lane and banks per lane.
  function automatic int unsigned hash_entries(int unsigned cfg);
    return (cfg == ConfigBringup) ? 512 : 4096;
  endfunction

  function automatic int unsigned hash_banks(int unsigned cfg);
    return (cfg == ConfigBringup) ? 4 : 16;
  endfunction

  // Compression window (largest match distance).
  function automatic int unsigned window_bytes(int unsigned cfg);
    return (cfg == ConfigBringup) ? 4096 : 32768;
  endfunction

  // Tokens per token-buffer half (each lane has two halves, ping-pong).
  function automatic int unsigned tok_buf_tokens(int unsigned cfg);
    return (cfg == ConfigBringup) ? 4096 : 16384;
  endfunction

  // Histogram bins a beat from a token buffer to the Huffman table builder, and code-table
  // entries a beat back to the encoder.
  function automatic int unsigned hist_bins_per_beat(int unsigned cfg);
    return config_valid(cfg) ? 8 : 0;
  endfunction

  function automatic int unsigned max_rd_outstanding(int unsigned cfg);
    return (cfg == ConfigBringup) ? 8 : 64;
  endfunction

  function automatic int unsigned max_wr_outstanding(int unsigned cfg);
    return (cfg == ConfigBringup) ? 4 : 32;
  endfunction

  function automatic int unsigned num_perf_counters(int unsigned cfg);
    return (cfg == ConfigBringup) ? 8 : 48;
  endfunction

  // On-chip event trace entries of 64 bits: 4 KiB in the server configuration.
  function automatic int unsigned trace_entries(int unsigned cfg);
    return (cfg == ConfigBringup) ? 256 : 512;
  endfunction

  // Inflate lane read cap: chunk requests in flight per lane and beats per chunk (server 4 KiB,
  // bring-up 1 KiB; doc/units/inflate_lane.rst, "Source reads and their cap").
  function automatic int unsigned inf_rd_chunks(int unsigned cfg);
    return (cfg == ConfigBringup) ? 2 : 16;
  endfunction

  function automatic int unsigned inf_rd_chunk_beats(int unsigned cfg);
    return (cfg == ConfigBringup) ? 32 : 8;
  endfunction

  // Read-DMA requesters: descriptor fetch, one feeder per compression lane, one per inflate lane,
  // then one encoder per compression lane (source re-read of blocks stored under huff=auto),
  // then the segment scheduler's output mover.
  function automatic int unsigned num_rd_requesters(int unsigned cfg);
    return 1 + 2 * num_cmp_lanes(cfg) + num_inf_lanes(cfg) + 1;
  endfunction

  // Write-DMA requesters: completion records and MSI, one encoder per compression lane, one
  // copy engine per inflate lane, the segment scheduler's output mover, then the debug unit's
  // job trace ring.
  function automatic int unsigned num_wr_requesters(int unsigned cfg);
    return 1 + num_cmp_lanes(cfg) + num_inf_lanes(cfg) + 2;
  endfunction

endpackage
