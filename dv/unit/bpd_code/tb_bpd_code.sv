module tb_bpd_code;
  import sar_bpd_pkg::*;

  localparam int ReportLimit = 40;
  localparam int Monomials = 3;

  typedef logic [DataQubits-1:0] row_t;

  int checks = 0;
  int failures = 0;
  row_t h[2][Positions];

  function automatic void expect_true(bit ok, string item);
    checks++;
    if (ok) return;
    failures++;
    if (failures <= ReportLimit) $display("FAIL %s", item);
  endfunction

  function automatic int wrap(int value, int size);
    return ((value % size) + size) % size;
  endfunction

  // position of the qubit that x^a y^b reaches from check (i, j)
  function automatic int shifted(int check, int a, int b);
    return TorusCols * wrap(check / TorusCols + a, TorusRows) +
        wrap(check % TorusCols + b, TorusCols);
  endfunction

  // rows from the polynomials: H_X = [A | B] and H_Z = [B^T | A^T], the transpose negating the
  // exponents
  function automatic row_t polynomial_row(int check_type, int check);
    int   a_terms  [Monomials][2] = '{'{3, 0}, '{0, 1}, '{0, 2}};
    int   b_terms  [Monomials][2] = '{'{0, 3}, '{1, 0}, '{2, 0}};
    row_t row = '0;
    for (int m = 0; m < Monomials; m++) begin
      if (check_type == CheckX) begin
        row[shifted(check, a_terms[m][0], a_terms[m][1])] ^= 1'b1;
        row[Positions+shifted(check, b_terms[m][0], b_terms[m][1])] ^= 1'b1;
      end else begin
        row[shifted(check, -b_terms[m][0], -b_terms[m][1])] ^= 1'b1;
        row[Positions+shifted(check, -a_terms[m][0], -a_terms[m][1])] ^= 1'b1;
      end
    end
    return row;
  endfunction

  function automatic int gf2_rank(row_t rows[Positions]);
    row_t work[Positions] = rows;
    int rank = 0;
    for (int col = 0; col < DataQubits && rank < Positions; col++) begin
      int pivot = -1;
      for (int r = rank; r < Positions; r++) begin
        if (work[r][col] && pivot < 0) pivot = r;
      end
      if (pivot < 0) continue;
      begin
        row_t swap = work[pivot];
        work[pivot] = work[rank];
        work[rank]  = swap;
      end
      for (int r = 0; r < Positions; r++) begin
        if (r != rank && work[r][col]) work[r] ^= work[rank];
      end
      rank++;
    end
    return rank;
  endfunction

  task automatic build_rows();
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < Positions; c++) begin
        h[t][c] = '0;
        for (int e = 0; e < CheckWeight; e++) h[t][c][data_qubit(t, e, c)] = 1'b1;
        expect_true(h[t][c] == polynomial_row(t, c), $sformatf(
                    "type %0d check %0d differs from the polynomials", t, c));
      end
    end
  endtask

  task automatic check_weights();
    for (int t = 0; t < 2; t++) begin
      for (int c = 0; c < Positions; c++) begin
        expect_true($countones(h[t][c]) == CheckWeight, $sformatf(
                    "type %0d check %0d has weight %0d", t, c, $countones(h[t][c])));
      end
      for (int q = 0; q < DataQubits; q++) begin
        int count = 0;
        for (int c = 0; c < Positions; c++) count += h[t][c][q];
        expect_true(count == 3, $sformatf("qubit %0d lies on %0d checks of type %0d", q, count, t));
      end
    end
  endtask

  // check_of_qubit finds the check that reaches a qubit through each edge of its side
  task automatic check_inverse();
    for (int t = 0; t < 2; t++) begin
      for (int e = 0; e < CheckWeight; e++) begin
        for (int p = 0; p < Positions; p++) begin
          int c = check_of_qubit(t, e, p);
          int side = e < SideEdges ? 0 : Positions;
          expect_true(qubit_of_check(t, e, c) == p, $sformatf(
                      "type %0d edge %0d: check_of_qubit(%0d) = %0d does not reach it", t, e, p, c
                      ));
          expect_true(h[t][c][side+p], $sformatf(
                      "type %0d edge %0d: check %0d lacks qubit %0d", t, e, c, side + p));
        end
      end
    end
  endtask

  task automatic check_ranks();
    int rank_x = gf2_rank(h[CheckX]);
    int rank_z = gf2_rank(h[CheckZ]);
    expect_true(rank_x == 66, $sformatf("rank of H_X is %0d", rank_x));
    expect_true(rank_z == 66, $sformatf("rank of H_Z is %0d", rank_z));
    expect_true(DataQubits - rank_x - rank_z == Observables, $sformatf(
                "k = %0d", DataQubits - rank_x - rank_z));
    for (int a = 0; a < Positions; a++) begin
      for (int b = 0; b < Positions; b++) begin
        expect_true(($countones(h[CheckX][a] & h[CheckZ][b]) % 2) == 0, $sformatf(
                    "X check %0d and Z check %0d overlap oddly", a, b));
      end
    end
  endtask

  initial begin
    build_rows();
    check_weights();
    check_inverse();
    check_ranks();
    $display("bpd code: %0d checks, %0d failures", checks, failures);
    if (failures != 0) $fatal(1, "bpd code: the package disagrees with the code");
    $finish;
  end
endmodule
