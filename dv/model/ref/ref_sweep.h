// Table sweep row counter

#pragma once

namespace sbp::ref {

// Steps through the macro rows one per cycle. A sweep runs after reset and
// after every request, and a request in mid-sweep starts again at row 0.
class RefSweep {
 public:
  explicit RefSweep(unsigned rows) : rows_(rows) { reset(); }

  void reset() {
    busy_ = true;
    row_ = 0;
  }
  bool busy() const { return busy_; }
  unsigned row() const { return row_; }

  // Advance at the clock edge, after the row of this cycle was cleared
  void clock(bool request) {
    if (request) {
      reset();
    } else if (busy_) {
      busy_ = row_ != rows_ - 1;
      if (busy_) ++row_;
    }
  }

 private:
  unsigned rows_;
  bool busy_ = true;
  unsigned row_ = 0;
};

}  // namespace sbp::ref
