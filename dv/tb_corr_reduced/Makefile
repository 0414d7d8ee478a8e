# Correlator bench on the layout's reduced correlator (16 channels, two commit entries)
REDUCED := 1
include $(dir $(lastword $(MAKEFILE_LIST)))../tb_corr/Makefile
