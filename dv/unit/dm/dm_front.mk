# the mutant runs build with -f on this name
include $(dir $(lastword $(MAKEFILE_LIST)))dm_unit.mk
