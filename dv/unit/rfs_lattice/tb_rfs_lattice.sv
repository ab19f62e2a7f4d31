module tb_rfs_lattice;
  import sar_rfs_pkg::*;

  localparam int ReportLimit = 40;
  localparam int Size = 13;

  int checks = 0;
  int failures = 0;
  int touching_pairs = 0;
  data_bits_t x_checks[Checks];
  data_bits_t z_checks[Checks];

  function automatic void expect_true(bit ok, string item);
    checks++;
    if (ok) return;
    failures++;
    if (failures <= ReportLimit) $display("FAIL %s", item);
  endfunction

  function automatic int qubit_at(int row, int col);
    return Size * row + col;
  endfunction

  // data qubits of patch plaquette (i, j) that exist
  function automatic data_bits_t plaquette(int i, int j);
    data_bits_t mask = '0;
    for (int row = i - 1; row <= i; row++) begin
      for (int col = j - 1; col <= j; col++) begin
        if (row >= 0 && row < Size && col >= 0 && col < Size) mask[qubit_at(row, col)] = 1'b1;
      end
    end
    return mask;
  endfunction

  // check 6i + s on plaquette column 2s + 1 + (i mod 2), X-type as is and Z-type turned
  task automatic check_supports();
    for (int c = 0; c < Checks; c++) begin
      int i = c / CheckSlots;
      int j = 2 * (c % CheckSlots) + 1 + i % 2;
      x_checks[c] = check_data(TypeX, c);
      z_checks[c] = check_data(TypeZ, c);
      expect_true(x_checks[c] == plaquette(i, j), $sformatf(
                  "X-type check %0d on plaquette (%0d, %0d)", c, i, j));
      expect_true(z_checks[c] == plaquette(j, Size - i), $sformatf(
                  "Z-type check %0d on plaquette (%0d, %0d)", c, j, Size - i));
    end
  endtask

  task automatic check_weights();
    for (int c = 0; c < Checks; c++) begin
      int i = c / CheckSlots;
      int weight = (i == 0 || i == CheckRows - 1) ? 2 : 4;
      expect_true($countones(x_checks[c]) == weight, $sformatf(
                  "X-type check %0d has weight %0d", c, weight));
      expect_true($countones(z_checks[c]) == weight, $sformatf(
                  "Z-type check %0d has weight %0d", c, weight));
      if (weight == 2) begin
        for (int q = 0; q < DataQubits; q++) begin
          if (z_checks[c][q]) begin
            expect_true(q % Size == 0 || q % Size == Size - 1, $sformatf(
                        "Z-type weight-two check %0d holds qubit %0d off columns 0 and 12", c, q));
          end
          if (x_checks[c][q]) begin
            expect_true(q / Size == 0 || q / Size == Size - 1, $sformatf(
                        "X-type weight-two check %0d holds qubit %0d off rows 0 and 12", c, q));
          end
        end
      end
    end
  endtask

  task automatic check_cover();
    for (int q = 0; q < DataQubits; q++) begin
      int x_count = 0;
      int z_count = 0;
      for (int c = 0; c < Checks; c++) begin
        x_count += x_checks[c][q];
        z_count += z_checks[c][q];
      end
      expect_true(x_count == 1 || x_count == 2, $sformatf(
                  "qubit %0d in %0d X-type checks", q, x_count));
      expect_true(z_count == 1 || z_count == 2, $sformatf(
                  "qubit %0d in %0d Z-type checks", q, z_count));
    end
  endtask

  task automatic check_commutation();
    for (int x = 0; x < Checks; x++) begin
      for (int z = 0; z < Checks; z++) begin
        int shared = $countones(x_checks[x] & z_checks[z]);
        expect_true(shared == 0 || shared == 2, $sformatf(
                    "X-type check %0d and Z-type check %0d share %0d qubits", x, z, shared));
        if (shared == 2) touching_pairs++;
      end
    end
  endtask

  task automatic check_turn();
    bit seen[DataQubits];
    foreach (seen[q]) seen[q] = 1'b0;
    for (int r = 0; r < Size; r++) begin
      for (int c = 0; c < Size; c++) begin
        int turned = int'(turn_qubit(qubit_at(r, c)));
        expect_true(turned == qubit_at(c, Size - 1 - r), $sformatf(
                    "turn of (%0d, %0d) gives qubit %0d", r, c, turned));
        if (turned >= 0 && turned < DataQubits) begin
          expect_true(!seen[turned], $sformatf("turn reaches qubit %0d twice", turned));
          seen[turned] = 1'b1;
        end
      end
    end
    foreach (seen[q]) expect_true(seen[q], $sformatf("turn misses qubit %0d", q));
  endtask

  task automatic check_logicals();
    data_bits_t logical_z = '0;
    data_bits_t logical_x = '0;
    for (int k = 0; k < Size; k++) begin
      logical_z[qubit_at(0, k)] = 1'b1;
      logical_x[qubit_at(k, 0)] = 1'b1;
    end
    for (int c = 0; c < Checks; c++) begin
      expect_true($countones(logical_z & x_checks[c]) % 2 == 0, $sformatf(
                  "logical Z overlaps X-type check %0d oddly", c));
      expect_true($countones(logical_x & z_checks[c]) % 2 == 0, $sformatf(
                  "logical X overlaps Z-type check %0d oddly", c));
    end
  endtask

  initial begin
    check_supports();
    check_weights();
    check_cover();
    check_commutation();
    check_turn();
    check_logicals();
    $display("rfs lattice: %0d checks, %0d failures, %0d of %0d check pairs share two qubits",
             checks, failures, touching_pairs, Checks * Checks);
    if (failures != 0) $fatal(1, "rfs lattice: the package disagrees with the patch");
    $finish;
  end
endmodule
