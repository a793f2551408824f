"""Reference model of the Banksia-GNSS baseband."""
