# Way-disable cost: a fully dirty way disabled under an all-hit stream of
# every thread. The test prints the figures and fails when one misses the
# requirement. Included by dv/dv.mk, whose tb_target rule runs it.
$(eval $(call tb_target,way-disable,way_disable_cost))
