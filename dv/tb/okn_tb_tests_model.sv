// Top-level tests of the cases found by the protocol models.
