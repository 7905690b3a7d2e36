Loop processor
--------------

This section is written with the loop processor.
