class cfi_tb_report;

  static int errors;
  static int limit = 40;

  static function void error(string text);
    errors++;
    if (errors <= limit) $error("%s", text);
    else if (errors == limit + 1) $display("further errors are counted but not printed");
  endfunction

endclass

typedef int cfi_basis_t[BasisMax][EnsMax];

class cfi_basis;

  static function int to_fixed(real value);
    real scaled;
    longint result;
    longint high;
    scaled = value * 2.0 ** CoefFrac;
    high = (longint'(1) << (CoefW - 1)) - 1;
    if (scaled >= 0.0) result = $rtoi(scaled + 0.5);
    else result = -$rtoi(-scaled + 0.5);
    if (result > high) result = high;
    if (result < -high - 1) result = -high - 1;
    return int'(result);
  endfunction

  static function real uniform();
    return real'($urandom_range(0, 2000000)) / 1000000.0 - 1.0;
  endfunction

  // modified Gram-Schmidt over n = 0..E-1, then rounded to the store's format
  static function void orthonormalize(int ensemble, int order, ref real vectors[BasisMax][EnsMax],
                                      ref cfi_basis_t coef);
    for (int k = 0; k <= order; k++) begin
      repeat (2) begin
        for (int j = 0; j < k; j++) begin
          real dot;
          dot = 0.0;
          for (int n = 0; n < ensemble; n++) dot += vectors[k][n] * vectors[j][n];
          for (int n = 0; n < ensemble; n++) vectors[k][n] -= dot * vectors[j][n];
        end
      end
      begin
        real norm;
        norm = 0.0;
        for (int n = 0; n < ensemble; n++) norm += vectors[k][n] * vectors[k][n];
        norm = $sqrt(norm);
        for (int n = 0; n < ensemble; n++) vectors[k][n] /= norm;
      end
    end
    foreach (coef[k, n]) coef[k][n] = 0;
    for (int k = 0; k <= order; k++)
      for (int n = 0; n < ensemble; n++) coef[k][n] = to_fixed(vectors[k][n]);
  endfunction

  static function void polynomial(int ensemble, int order, ref cfi_basis_t coef);
    real vectors[BasisMax][EnsMax];
    real centre;
    centre = real'(ensemble - 1) / 2.0;
    for (int k = 0; k < BasisMax; k++)
      for (int n = 0; n < EnsMax; n++) begin
        vectors[k][n] = 1.0;
        for (int p = 0; p < k; p++) vectors[k][n] *= (real'(n) - centre) / centre;
      end
    orthonormalize(ensemble, order, vectors, coef);
  endfunction

  static function void random_orthonormal(int ensemble, int order, ref cfi_basis_t coef);
    real vectors[BasisMax][EnsMax];
    for (int k = 0; k < BasisMax; k++)
      for (int n = 0; n < EnsMax; n++) vectors[k][n] = uniform();
    orthonormalize(ensemble, order, vectors, coef);
  endfunction

endclass
