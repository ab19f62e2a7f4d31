#include "sar_bpd_graph.h"

#include <stdexcept>
#include <utility>

namespace bpd_check {

Gf2Matrix::Gf2Matrix(int rows, int cols)
    : rows_(rows), cols_(cols), bits_(static_cast<size_t>(rows) * ((cols + 63) / 64), 0) {}

Gf2Matrix Gf2Matrix::identity(int size) {
  Gf2Matrix m(size, size);
  for (int k = 0; k < size; ++k) m.set(k, k, true);
  return m;
}

bool Gf2Matrix::get(int row, int col) const {
  return bits_[static_cast<size_t>(row) * words() + col / 64] >> (col % 64) & 1;
}

void Gf2Matrix::set(int row, int col, bool value) {
  uint64_t& word = bits_[static_cast<size_t>(row) * words() + col / 64];
  uint64_t bit = uint64_t(1) << (col % 64);
  word = value ? (word | bit) : (word & ~bit);
}

void Gf2Matrix::flip(int row, int col) {
  bits_[static_cast<size_t>(row) * words() + col / 64] ^= uint64_t(1) << (col % 64);
}

int Gf2Matrix::row_weight(int row) const {
  int weight = 0;
  for (int col = 0; col < cols_; ++col) weight += get(row, col);
  return weight;
}

int Gf2Matrix::col_weight(int col) const {
  int weight = 0;
  for (int row = 0; row < rows_; ++row) weight += get(row, col);
  return weight;
}

bool Gf2Matrix::is_zero() const {
  for (uint64_t word : bits_)
    if (word) return false;
  return true;
}

Gf2Matrix Gf2Matrix::operator+(const Gf2Matrix& other) const {
  if (rows_ != other.rows_ || cols_ != other.cols_)
    throw std::invalid_argument("sum of unequal sizes");
  Gf2Matrix sum = *this;
  for (size_t k = 0; k < bits_.size(); ++k) sum.bits_[k] ^= other.bits_[k];
  return sum;
}

Gf2Matrix Gf2Matrix::operator*(const Gf2Matrix& other) const {
  if (cols_ != other.rows_) throw std::invalid_argument("product of unequal sizes");
  Gf2Matrix product(rows_, other.cols_);
  for (int row = 0; row < rows_; ++row) {
    for (int inner = 0; inner < cols_; ++inner) {
      if (!get(row, inner)) continue;
      for (int word = 0; word < product.words(); ++word)
        product.bits_[static_cast<size_t>(row) * product.words() + word] ^=
            other.bits_[static_cast<size_t>(inner) * other.words() + word];
    }
  }
  return product;
}

bool Gf2Matrix::operator==(const Gf2Matrix& other) const {
  return rows_ == other.rows_ && cols_ == other.cols_ && bits_ == other.bits_;
}

Gf2Matrix Gf2Matrix::transpose() const {
  Gf2Matrix t(cols_, rows_);
  for (int row = 0; row < rows_; ++row)
    for (int col = 0; col < cols_; ++col)
      if (get(row, col)) t.set(col, row, true);
  return t;
}

Gf2Matrix Gf2Matrix::beside(const Gf2Matrix& right) const {
  if (rows_ != right.rows_) throw std::invalid_argument("side by side of unequal heights");
  Gf2Matrix joined(rows_, cols_ + right.cols_);
  for (int row = 0; row < rows_; ++row) {
    for (int col = 0; col < cols_; ++col) joined.set(row, col, get(row, col));
    for (int col = 0; col < right.cols_; ++col) joined.set(row, cols_ + col, right.get(row, col));
  }
  return joined;
}

std::vector<uint8_t> Gf2Matrix::row_bits(int row) const {
  std::vector<uint8_t> bits(cols_);
  for (int col = 0; col < cols_; ++col) bits[col] = get(row, col);
  return bits;
}

// cyclic shift S of size n with S[a][a + 1 mod n] = 1, and the Kronecker product that places it
// on the row or the column index of the torus
namespace {

Gf2Matrix cyclic(int n) {
  Gf2Matrix s(n, n);
  for (int a = 0; a < n; ++a) s.set(a, (a + 1) % n, true);
  return s;
}

Gf2Matrix kron(const Gf2Matrix& left, const Gf2Matrix& right) {
  Gf2Matrix k(left.rows() * right.rows(), left.cols() * right.cols());
  for (int a = 0; a < left.rows(); ++a)
    for (int b = 0; b < left.cols(); ++b)
      if (left.get(a, b))
        for (int c = 0; c < right.rows(); ++c)
          for (int d = 0; d < right.cols(); ++d)
            if (right.get(c, d)) k.set(a * right.rows() + c, b * right.cols() + d, true);
  return k;
}

Gf2Matrix check_x_matrix() { return poly_a().beside(poly_b()); }
Gf2Matrix check_z_matrix() { return poly_b().transpose().beside(poly_a().transpose()); }

}  // namespace

// position 6i + j puts i in the major index, so x acts on the first factor
Gf2Matrix shift_x() { return kron(cyclic(kRows), Gf2Matrix::identity(kCols)); }
Gf2Matrix shift_y() { return kron(Gf2Matrix::identity(kRows), cyclic(kCols)); }

Gf2Matrix power(const Gf2Matrix& m, int exponent) {
  Gf2Matrix result = Gf2Matrix::identity(m.rows());
  for (int n = 0; n < exponent; ++n) result = result * m;
  return result;
}

Gf2Matrix poly_a() {
  Gf2Matrix x = shift_x();
  Gf2Matrix y = shift_y();
  return power(x, 3) + y + power(y, 2);
}

Gf2Matrix poly_b() {
  Gf2Matrix x = shift_x();
  Gf2Matrix y = shift_y();
  return power(y, 3) + x + power(x, 2);
}

Gf2Matrix check_matrix(int check_type) {
  static const Gf2Matrix hx = check_x_matrix();
  static const Gf2Matrix hz = check_z_matrix();
  return check_type == 0 ? hx : hz;
}

namespace {

// rows reduced in place to echelon form; returns the pivot column of each pivot row
std::vector<int> eliminate(std::vector<std::vector<uint8_t>>* rows, int cols) {
  std::vector<int> pivots;
  size_t next = 0;
  for (int col = 0; col < cols && next < rows->size(); ++col) {
    size_t found = next;
    while (found < rows->size() && !(*rows)[found][col]) ++found;
    if (found == rows->size()) continue;
    std::swap((*rows)[next], (*rows)[found]);
    for (size_t other = 0; other < rows->size(); ++other) {
      if (other == next || !(*rows)[other][col]) continue;
      for (int k = 0; k < cols; ++k) (*rows)[other][k] ^= (*rows)[next][k];
    }
    pivots.push_back(col);
    ++next;
  }
  return pivots;
}

std::vector<std::vector<uint8_t>> rows_of(const Gf2Matrix& m) {
  std::vector<std::vector<uint8_t>> rows;
  for (int row = 0; row < m.rows(); ++row) rows.push_back(m.row_bits(row));
  return rows;
}

}  // namespace

int rank(const Gf2Matrix& m) {
  auto rows = rows_of(m);
  return static_cast<int>(eliminate(&rows, m.cols()).size());
}

// a kernel vector per free column of the reduced matrix
std::vector<QubitRow> kernel(const Gf2Matrix& m) {
  if (m.cols() != kQubits) throw std::invalid_argument("kernel of a matrix that is not 144 wide");
  auto rows = rows_of(m);
  std::vector<int> pivots = eliminate(&rows, m.cols());
  std::vector<bool> is_pivot(m.cols(), false);
  for (int col : pivots) is_pivot[col] = true;

  std::vector<QubitRow> basis;
  for (int free = 0; free < m.cols(); ++free) {
    if (is_pivot[free]) continue;
    QubitRow v;
    v[free] = true;
    for (size_t r = 0; r < pivots.size(); ++r)
      if (rows[r][free]) v[pivots[r]] = true;
    basis.push_back(v);
  }
  return basis;
}

std::vector<QubitRow> logical_basis(int check_type) {
  Gf2Matrix own = check_matrix(check_type);
  Gf2Matrix other = check_matrix(1 - check_type);

  // span of the own rows, grown by each kernel vector that leaves it
  auto span = rows_of(own);
  int span_rank = rank(own);
  std::vector<QubitRow> basis;
  for (const QubitRow& candidate : kernel(other)) {
    std::vector<uint8_t> bits(kQubits);
    for (int q = 0; q < kQubits; ++q) bits[q] = candidate[q];
    auto trial = span;
    trial.push_back(bits);
    auto reduced = trial;
    int trial_rank = static_cast<int>(eliminate(&reduced, kQubits).size());
    if (trial_rank == span_rank) continue;
    span = trial;
    span_rank = trial_rank;
    basis.push_back(candidate);
  }
  return basis;
}

CheckRow syndrome(const Gf2Matrix& h, const QubitRow& error) {
  CheckRow s;
  for (int c = 0; c < h.rows(); ++c) {
    bool parity = false;
    for (int q = 0; q < h.cols(); ++q) parity ^= h.get(c, q) && error[q];
    s[c] = parity;
  }
  return s;
}

CheckRow syndrome(int check_type, const QubitRow& error) {
  static const auto columns = [] {
    std::vector<std::vector<CheckRow>> table(2, std::vector<CheckRow>(kQubits));
    for (int type = 0; type < 2; ++type) {
      Gf2Matrix h = check_matrix(type);
      for (int c = 0; c < kChecks; ++c)
        for (int q = 0; q < kQubits; ++q)
          if (h.get(c, q)) table[type][q][c] = true;
    }
    return table;
  }();
  CheckRow s;
  if (error.none()) return s;
  for (int q = 0; q < kQubits; ++q)
    if (error[q]) s ^= columns[check_type][q];
  return s;
}

std::vector<CheckRow> detection_events(const std::vector<CheckRow>& measurements) {
  std::vector<CheckRow> events;
  CheckRow previous;
  for (const CheckRow& m : measurements) {
    events.push_back(m ^ previous);
    previous = m;
  }
  return events;
}

std::vector<CheckRow> window_events(int check_type, const std::vector<QubitRow>& data,
                                    const std::vector<CheckRow>& meas, bool final_window) {
  int rounds = static_cast<int>(data.size());
  std::vector<CheckRow> events(rounds);
  for (int t = 0; t < rounds; ++t) {
    events[t] = syndrome(check_type, data[t]);
    if (t > 0 && t - 1 < static_cast<int>(meas.size())) events[t] ^= meas[t - 1];
    bool own_meas = !(final_window && t == rounds - 1);
    if (own_meas && t < static_cast<int>(meas.size())) events[t] ^= meas[t];
  }
  return events;
}

}  // namespace bpd_check
