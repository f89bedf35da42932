# keep every unit of the top level as its own module
setattr -mod -set keep_hierarchy 1 cuwb_top/c:* %M
