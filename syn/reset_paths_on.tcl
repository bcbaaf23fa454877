# Reset paths are timed again from placement on
unset_path_exceptions -from $::dfy_reset_sources
