"""Transaction-level model of il_l1calo and the generator of its top-level test cases."""
