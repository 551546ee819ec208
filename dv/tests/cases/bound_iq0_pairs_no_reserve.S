#define RESERVE 0
#include "bound_iq0_pairs.S"
