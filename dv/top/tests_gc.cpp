// Top-level tests of the garbage collector

#include "tests.h"

namespace iol {
namespace {}  // namespace
}  // namespace iol
