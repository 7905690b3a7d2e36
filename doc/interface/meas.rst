Measurements
------------

This section is written with the measurement unit.
