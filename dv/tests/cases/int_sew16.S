# =============================================================================
# int_sew16.S : integer and fixed-point instructions at SEW 16
# =============================================================================

#include "chv_test.h"
#include "int_ops.inc"

        INT_PROGRAM e16, 7
