pzl_demap
---------

To be written.
