// Empty type-parameter file for the lane block, see the full model in dv/bf/bf.mk
