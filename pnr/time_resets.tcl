# The reset tree is built by the repair after global placement, so the recovery
# and removal checks that the constraints leave out until then count from here on.
unset_path_exceptions -to [all_registers -async_pins]
