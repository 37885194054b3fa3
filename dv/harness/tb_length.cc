#include "tb_length.h"

namespace gwtb {

// every micro-op fetched so far stays in the program, including those still waiting in decode
void Env::end_programs() {
  auto *limited = static_cast<LimitedProgram *>(source_);
  for (int t = 0; t < NUM_THREADS; t++) limited->close(t, th_[t].cursor);
  note("random stream closed at cycle " + std::to_string(cycle_));
}

}  // namespace gwtb
