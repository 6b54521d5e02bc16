"""Transaction-level reference model of the cell search block."""
