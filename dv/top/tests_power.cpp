// Top-level tests of power loss and recovery

#include "tests.h"

namespace iol {
namespace {}  // namespace
}  // namespace iol
