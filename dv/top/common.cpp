// Harness common definitions

#include <cstdarg>

#include "common.h"

namespace iol {

Failures& failures() {
  static Failures f;
  return f;
}

std::string strf(const char* fmt, ...) {
  char buffer[2048];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

std::string hex_beat(const Beat& beat) {
  std::string s;
  for (int i = kBeatBytes - 1; i >= 0; --i) s += strf("%02x", beat.b[i]);
  return s;
}

}  // namespace iol
