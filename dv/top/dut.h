// Device under test behind the pin bundles
#pragma once

#include "pins.h"

namespace iol {

class DutPort {
 public:
  virtual ~DutPort() = default;
  virtual void set_clock(bool level) = 0;
  virtual void eval() = 0;
  virtual void read_outputs(Pins& pins) = 0;
  virtual void write_inputs(const Pins& pins) = 0;
  virtual void finish() = 0;
  virtual uint64_t time() const = 0;
  virtual bool got_error() const = 0;
  virtual void enable_assertions(bool on) = 0;
};

std::unique_ptr<DutPort> make_dut(int argc, char** argv, uint64_t seed, int channels);

}  // namespace iol
