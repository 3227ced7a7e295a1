// A taken override on a stale 32-bit bnez at 0x10001c06 whose first halfword
// is the upper half of an addi at 0x10001c04. The add at 0x10001c08 runs past
// the stale end and is corrected, so it must follow the addi in the block.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 6
#define OVERRIDE_SITES F
#define SITE_COUNT 1
#include "stale_override.h"
