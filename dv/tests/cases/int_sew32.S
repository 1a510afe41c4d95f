# =============================================================================
# int_sew32.S : integer and fixed-point instructions at SEW 32
# =============================================================================

#include "chv_test.h"
#include "int_ops.inc"

        INT_PROGRAM e32, 3
