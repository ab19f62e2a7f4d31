#pragma once

#include <bitset>
#include <cstdint>
#include <vector>

namespace bpd_check {

constexpr int kRows = 12;
constexpr int kCols = 6;
constexpr int kChecks = kRows * kCols;
constexpr int kQubits = 2 * kChecks;

using CheckRow = std::bitset<kChecks>;
using QubitRow = std::bitset<kQubits>;

// dense matrix over GF(2), one bit vector per row
class Gf2Matrix {
 public:
  Gf2Matrix() = default;
  Gf2Matrix(int rows, int cols);
  static Gf2Matrix identity(int size);

  int rows() const { return rows_; }
  int cols() const { return cols_; }
  bool get(int row, int col) const;
  void set(int row, int col, bool value);
  void flip(int row, int col);
  int row_weight(int row) const;
  int col_weight(int col) const;
  bool is_zero() const;

  Gf2Matrix operator+(const Gf2Matrix& other) const;
  Gf2Matrix operator*(const Gf2Matrix& other) const;
  bool operator==(const Gf2Matrix& other) const;
  Gf2Matrix transpose() const;
  Gf2Matrix beside(const Gf2Matrix& right) const;  // [this | right]
  std::vector<uint8_t> row_bits(int row) const;

 private:
  int words() const { return (cols_ + 63) / 64; }
  int rows_ = 0;
  int cols_ = 0;
  std::vector<uint64_t> bits_;
};

// x: (i, j) -> (i + 1, j) and y: (i, j) -> (i, j + 1) on the 12 x 6 torus; entry (c, q) is set
// when the monomial maps check c to qubit position q
Gf2Matrix shift_x();
Gf2Matrix shift_y();
Gf2Matrix power(const Gf2Matrix& m, int exponent);

// A = x^3 + y + y^2, B = y^3 + x + x^2
Gf2Matrix poly_a();
Gf2Matrix poly_b();

// H_X = [A | B], H_Z = [B^T | A^T]; check_type 0 is X, 1 is Z
Gf2Matrix check_matrix(int check_type);

int rank(const Gf2Matrix& m);
std::vector<QubitRow> kernel(const Gf2Matrix& m);

// 12 logical operators that the observables of a decoder of check_type watch: vectors of the
// kernel of the other type's matrix that are independent of the rows of its own matrix, so the
// parity of a residual error with them is the logical outcome
std::vector<QubitRow> logical_basis(int check_type);

// syndrome of a data error
CheckRow syndrome(const Gf2Matrix& h, const QubitRow& error);
CheckRow syndrome(int check_type, const QubitRow& error);  // from cached columns, for long runs

// detection events d[r] = m[r] xor m[r - 1] of a run, m[-1] = 0
std::vector<CheckRow> detection_events(const std::vector<CheckRow>& measurements);

// detection events that decisions of a window produce: D(c, t) is the xor of E(q, t) over the
// qubits of check c, of M(c, t - 1) and of M(c, t), where a final window has no M(c, R - 1)
std::vector<CheckRow> window_events(int check_type, const std::vector<QubitRow>& data,
                                    const std::vector<CheckRow>& meas, bool final_window);

}  // namespace bpd_check
