`verilator_config

// Coverage exclusions, each with its reason. Only code that cannot run is excluded.
