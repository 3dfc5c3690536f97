// Output beats against the model, bit for bit and in order, plus the block shape and the orthogonality of
// every pixel to the basis that the model publishes for its block.
class cfi_ecf_tb_scoreboard;

  cfi_ecf_model model;
  cfi_ecf_tb_coverage coverage;

  // block being output
  cfi_ecf_exp_block current;
  int position;
  int rank_seen;
  logic [31:0] pixel_out[FramesMax];

  int ranks[$];
  longint beats_matched;
  longint beats_seen;
  int blocks_seen;
  int mismatches;
  longint pixels_checked;
  longint pixels_skipped;
  real worst_margin;

  function new(cfi_ecf_model model);
    this.model = model;
    worst_margin = 1.0e30;
    flush();
  endfunction

  function void flush();
    current = null;
    position = 0;
  endfunction

  function void mismatch(string text);
    mismatches++;
    cfi_ecf_tb_report::error($sformatf("scoreboard: %s", text));
  endfunction

  // output beat taken on the current edge
  function void observe(logic [31:0] tdata, logic [TuserOutW-1:0] tuser, logic tlast);
    string result;
    int frames;
    int total;
    int rank;
    beats_seen++;
    if (position == 0) begin
      current = model.blocks.size() > 0 ? model.blocks[0] : null;
      rank_seen = int'(tuser[TuserRankLsb+:RankW]);
    end
    result = model.out_beat(tdata, tuser, tlast);
    if (result != "")
      mismatch($sformatf("beat %0d of block %0d: seen tdata %08h tuser %02h tlast %b, %s", position, blocks_seen,
                         tdata, tuser, tlast, result));
    else beats_matched++;
    if (current == null) begin
      mismatch($sformatf("output beat tdata %08h tuser %02h tlast %b with no complete block", tdata, tuser, tlast));
      return;
    end

    // shape of the block from its own configuration
    frames = int'(current.cfg.frames);
    total = current.beats_total();
    rank = int'(tuser[TuserRankLsb+:RankW]);
    if (tuser[TuserFirstBit] !== (position == 0) || tuser[TuserPixelBit] !== (position % frames == 0) ||
        tlast !== (position == total - 1))
      mismatch($sformatf("block %0d beat %0d of %0d (N=%0d): markers tuser %02h tlast %b", blocks_seen, position,
                         total, frames, tuser, tlast));
    if (rank != rank_seen) mismatch($sformatf("block %0d beat %0d: rank %0d changed from %0d", blocks_seen, position,
                                              rank, rank_seen));
    if (rank + 2 > int'(current.cfg.vectors) ||
        (current.cfg.rank_mode == RankFixed && rank > int'(current.cfg.rank)) ||
        (current.cfg.rank_mode == RankAdaptive && rank > int'(current.cfg.rank_max)))
      mismatch($sformatf("block %0d: rank %0d outside the set %s", blocks_seen, rank,
                         cfi_ecf_cfg_string(current.cfg)));

    pixel_out[position%frames] = tdata;
    if (position % frames == frames - 1) check_pixel(position / frames, rank);
    if (coverage != null) coverage.sample_out(tdata, rank);
    position++;
    if (position == total || tlast === 1'b1) begin
      position = 0;
      blocks_seen++;
      ranks.push_back(rank_seen);
      current = null;
    end
  endfunction

  // orthogonality of one output pixel to the first rank vectors, in input LSB
  function void check_pixel(int pixel, int rank);
    cfi_ecf_block_result result;
    int frames;
    int pixels;
    int gain;
    real vr[VectorsMax][FramesMax];
    real vi[VectorsMax][FramesMax];
    real pr[VectorsMax];
    real pi[VectorsMax];
    real port_step;
    if (rank == 0) return;
    if (current.results.size() != 1 || !current.data_known) begin
      pixels_skipped++;
      return;
    end
    result = current.results[0];
    frames = int'(current.cfg.frames);
    pixels = int'(current.cfg.pixels);
    gain = int'(current.cfg.gain);

    // a part on a rail may have saturated
    for (int n = 0; n < frames; n++)
      if (pixel_out[n][15:0] inside {16'h7FFF, 16'h8000} || pixel_out[n][31:16] inside {16'h7FFF, 16'h8000}) begin
        pixels_skipped++;
        return;
      end

    for (int j = 0; j < rank; j++)
      for (int n = 0; n < frames; n++) begin
        vr[j][n] = real'($signed(result.basis_rows[n][BasisWordW*j+:BasisW])) / real'(1 << BasisFrac);
        vi[j][n] = real'($signed(result.basis_rows[n][BasisWordW*j+BasisW+:BasisW])) / real'(1 << BasisFrac);
      end

    // exact projections p_l of the input pixel
    for (int l = 0; l < rank; l++) begin
      pr[l] = 0.0;
      pi[l] = 0.0;
      for (int n = 0; n < frames; n++) begin
        real xr;
        real xi;
        xr = real'(current.xi[n*pixels+pixel]);
        xi = real'(current.xq[n*pixels+pixel]);
        pr[l] += vr[l][n] * xr + vi[l][n] * xi;
        pi[l] += vr[l][n] * xi - vi[l][n] * xr;
      end
    end

    // each port part is y times 2^g rounded, so it is off from y by at most half a step
    port_step = 1.0 / real'(1 << gain);
    for (int j = 0; j < rank; j++) begin
      real sr;
      real si;
      real bound;
      real norm1;
      real dot;
      sr = 0.0;
      si = 0.0;
      norm1 = 0.0;
      for (int n = 0; n < frames; n++) begin
        real yr;
        real yi;
        yr = real'($signed(pixel_out[n][15:0])) * port_step;
        yi = real'($signed(pixel_out[n][31:16])) * port_step;
        sr += vr[j][n] * yr + vi[j][n] * yi;
        si += vr[j][n] * yi - vi[j][n] * yr;
        norm1 += $sqrt(vr[j][n] * vr[j][n] + vi[j][n] * vi[j][n]);
      end
      bound = 0.000011 + (0.000173 + 0.7072 * port_step) * norm1;
      for (int l = 0; l < rank; l++) begin
        real gr;
        real gi;
        gr = 0.0;
        gi = 0.0;
        for (int n = 0; n < frames; n++) begin
          gr += vr[j][n] * vr[l][n] + vi[j][n] * vi[l][n];
          gi += vr[j][n] * vi[l][n] - vi[j][n] * vr[l][n];
        end
        if (l == j) gr -= 1.0;
        bound += $sqrt(gr * gr + gi * gi) * ($sqrt(pr[l] * pr[l] + pi[l] * pi[l]) + 0.000011);
      end
      bound = bound * 1.000001 + 1.0e-9;
      dot = $sqrt(sr * sr + si * si);
      if (bound - dot < worst_margin) worst_margin = bound - dot;
      if (dot > bound)
        mismatch($sformatf("block %0d pixel %0d: |v_%0d^H y| = %.6f LSB over the bound %.6f", blocks_seen, pixel, j,
                           dot, bound));
    end
    pixels_checked++;
  endfunction

  function bit idle();
    return position == 0;
  endfunction

  function void report_leftovers();
    if (position != 0) mismatch($sformatf("block %0d ended after %0d beats", blocks_seen, position));
    if (model.blocks.size() > 0)
      mismatch($sformatf("%0d complete blocks not output in full, the first of %0d beats", model.blocks.size(),
                         model.blocks[0].beats_total()));
  endfunction

endclass
