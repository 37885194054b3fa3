#pragma once

#include "tb_env.h"

namespace gwtb {

// a program source whose programs end where the decode model stood when the stream closed
class LimitedProgram : public ProgramSource {
 public:
  explicit LimitedProgram(ProgramSource *inner) : inner_(inner) { open(); }

  bool fetch(int thread, int64_t index, ProgOp &op) override {
    return index < end_[thread] && inner_->fetch(thread, index, op);
  }
  void reset() override {
    open();
    inner_->reset();
  }
  uint64_t initial_reg(int thread, bool fp, int areg) override { return inner_->initial_reg(thread, fp, areg); }
  uint8_t initial_mem(int thread, uint64_t offset) override { return inner_->initial_mem(thread, offset); }

  void close(int thread, int64_t end) { end_[thread] = end; }

 private:
  void open() {
    for (auto &end : end_) end = INT64_MAX;
  }

  ProgramSource *inner_;
  int64_t end_[NUM_THREADS];
};

}  // namespace gwtb
