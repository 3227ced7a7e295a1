// A taken override on a stale 32-bit bnez at 0x10000d0c, the upper half of a
// jr at 0x10000d0a whose target is the add right after it. The decoder reads
// on past the jr and corrects the add at 0x10000d0e, which runs past the stale
// end, and the add must follow the jr.
// #tb: count_from @switched
// #tb: count_min SQ_PREDECODE 6
#define OVERRIDE_SITES H
#define SITE_COUNT 1
#include "stale_override.h"
