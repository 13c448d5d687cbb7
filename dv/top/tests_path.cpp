// Top-level tests of the built path and the registers

#include "tests.h"

namespace iol {
namespace {}  // namespace
}  // namespace iol
