// ============================================================================
// bxm_ntt_defs.vh : NTT butterfly geometry shared by bxm_ntt and its twiddles
// ============================================================================
// Included inside a module body that defines LOG_LANES and LOG_BEAT.

  // Butterfly modes
  localparam [1:0] MODE_CT = 2'd0;
  localparam [1:0] MODE_GS = 2'd1;
  localparam [1:0] MODE_SCALE = 2'd2;

  // Function temporaries are plain integers holding narrow values
  /* verilator lint_off UNUSEDSIGNAL */

  // A block holds max(E, 2 LANES) elements. Butterfly kappa = c LANES + lane
  // of beat c in its block handles pair k of group half, with k = kappa mod
  // E/2 and half = kappa / (E/2).
  function automatic integer block_log;
    input integer loge;
    begin
      block_log = (loge > LOG_BEAT) ? loge : LOG_BEAT;
    end
  endfunction

  function automatic integer kappa_of;
    input integer op_index;
    input integer loge;
    input integer lane;
    begin
      kappa_of = ((op_index & ((1 << (block_log(loge) - LOG_BEAT)) - 1)) << LOG_LANES) + lane;
    end
  endfunction

  // Buffer rows of a butterfly beat
  // A Cooley-Tukey beat reads the rows holding k and k + E/2 and writes the
  // rows holding 2k and 2k + 1. Gentleman-Sande does the reverse, and a
  // scale beat reads and writes one row.
  function automatic [4:0] half_row;
    input [4:0] op_index;
    input [2:0] loge;
    integer logc;
    integer row;
    begin
      logc = block_log({29'd0, loge}) - LOG_BEAT;
      row = ((({27'd0, op_index}) >> logc) << (logc + 1)) + ({27'd0, op_index} & ((1 << logc) - 1));
      half_row = row[4:0];
    end
  endfunction

  function automatic [4:0] row_step;
    input [2:0] loge;
    integer logc;
    integer step;
    begin
      logc     = block_log({29'd0, loge}) - LOG_BEAT;
      step     = 1 << logc;
      row_step = step[4:0];
    end
  endfunction

  function automatic [1:0] logc_of;
    input [2:0] loge;
    integer logc;
    begin
      logc    = block_log({29'd0, loge}) - LOG_BEAT;
      logc_of = logc[1:0];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
